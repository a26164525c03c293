from sim_util import run_sim


def test_alq_mem_if():
    run_sim(
        toplevel="alq_mem_if",
        test_module="tb_alq_mem_if",
        build_dir="build/mem_ctrl/mem_if",
        sources=["rtl/top/alq_mem_if.sv", "rtl/top/check/alq_mem_if_chk.sv"],
        seed=5,
    )
