from sim_util import run_sim


def test_alq_maint():
    run_sim(
        toplevel="alq_maint",
        test_module="tb_alq_maint",
        build_dir="build/maint/engine",
        sources=["rtl/top/alq_maint.sv", "rtl/top/check/alq_maint_chk.sv"],
        parameters={"Sets": 64, "Ways": 4},
        seed=5,
    )


def test_alq_ctrl_maint():
    run_sim(
        toplevel="alq_ctrl",
        test_module="tb_alq_ctrl_maint",
        build_dir="build/maint/ctrl",
        sources=[
            "rtl/top/alq_ctrl_counter.sv",
            "rtl/top/alq_ctrl_counts.sv",
            "rtl/top/alq_ctrl_errors.sv",
            "rtl/top/alq_ctrl.sv",
            "rtl/top/check/alq_ctrl_chk.sv",
        ],
        seed=3,
    )
