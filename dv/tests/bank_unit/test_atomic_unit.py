from sim_util import run_sim


def test_atomic_unit():
    run_sim(
        toplevel="alq_atomic",
        test_module="tb_atomic_unit",
        build_dir="build/bank_unit/atomic_unit",
        sources=[
            "rtl/bank/alq_data_pkg.sv",
            "rtl/bank/alq_atomic.sv",
            "rtl/bank/check/alq_atomic_chk.sv",
        ],
        seed=21,
    )
