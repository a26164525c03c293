from sim_util import run_sim


# directed cases for control lines that the other tests leave unexercised
def test_ctrl_coverage_gaps():
    run_sim(
        toplevel="alq_ctrl",
        test_module="tb_ctrl_coverage_gaps",
        build_dir="build/ctrl_gaps",
        sources=[
            "rtl/top/alq_ctrl_counter.sv",
            "rtl/top/alq_ctrl_counts.sv",
            "rtl/top/alq_ctrl_errors.sv",
            "rtl/top/alq_ctrl.sv",
            "rtl/top/check/alq_ctrl_chk.sv",
        ],
        seed=3,
    )
