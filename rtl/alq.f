rtl/alq_pkg.sv
-f rtl/common.f
-f rtl/bank.f
-f rtl/top.f
