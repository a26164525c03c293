from sim_util import run_sim


def test_alq_prefetch():
    run_sim(
        toplevel="alq_prefetch",
        test_module="tb_alq_prefetch",
        build_dir="build/prefetch",
        sources=[
            "rtl/top/alq_prefetch.sv",
            "rtl/top/check/alq_prefetch_chk.sv",
        ],
        seed=5,
    )
