import pytest
from sim_util import run_sim


@pytest.mark.parametrize("n, grants", [(10, 2), (3, 1), (2, 2), (16, 1)])
def test_alq_arb_age(n, grants):
    run_sim(
        toplevel="alq_arb_age",
        test_module="tb_alq_arb_age",
        build_dir=f"build/common/arb_age_{n}_{grants}",
        parameters={"N": n, "GRANTS": grants},
        seed=31 + n + grants,
    )


@pytest.mark.parametrize("n", [1, 3, 8])
def test_alq_arb_rr(n):
    run_sim(
        toplevel="alq_arb_rr",
        test_module="tb_alq_arb_rr",
        build_dir=f"build/common/arb_rr_{n}",
        parameters={"N": n},
        seed=41 + n,
    )


def test_alq_reset_sync():
    run_sim(
        toplevel="alq_reset_sync",
        test_module="tb_alq_reset_sync",
        build_dir="build/common/reset_sync",
        seed=5,
    )


def test_alq_secded_enc():
    run_sim(
        toplevel="alq_secded_enc",
        test_module="tb_alq_secded_enc",
        build_dir="build/common/secded_enc",
        seed=7,
    )


def test_alq_secded_dec():
    run_sim(
        toplevel="alq_secded_dec",
        test_module="tb_alq_secded_dec",
        build_dir="build/common/secded_dec",
        seed=9,
    )


@pytest.mark.parametrize("ways", [2, 4, 16])
def test_alq_plru(ways):
    run_sim(
        toplevel="alq_plru",
        test_module="tb_alq_plru",
        build_dir=f"build/common/plru_{ways}",
        parameters={"WAYS": ways},
        seed=13 + ways,
    )
