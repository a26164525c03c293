from sim_util import run_sim


def test_alq_ctrl():
    run_sim(
        toplevel="alq_ctrl",
        test_module="tb_alq_ctrl",
        build_dir="build/mem_ctrl/ctrl",
        sources=[
            "rtl/top/alq_ctrl_counter.sv",
            "rtl/top/alq_ctrl_counts.sv",
            "rtl/top/alq_ctrl_errors.sv",
            "rtl/top/alq_ctrl.sv",
            "rtl/top/check/alq_ctrl_chk.sv",
        ],
        seed=3,
    )
