import pytest
from sim_util import run_sim


@pytest.mark.parametrize("max_credits", [1, 4, 15])
def test_alq_credit_tx(max_credits):
    run_sim(
        toplevel="alq_credit_tx",
        test_module="tb_alq_credit_tx",
        build_dir=f"build/common/credit_tx_{max_credits}",
        parameters={"MAX_CREDITS": max_credits},
        seed=11 + max_credits,
    )


@pytest.mark.parametrize("credits, free_ports", [(1, 1), (8, 1), (8, 2), (15, 3)])
def test_alq_credit_rx(credits, free_ports):
    run_sim(
        toplevel="alq_credit_rx",
        test_module="tb_alq_credit_rx",
        build_dir=f"build/common/credit_rx_{credits}_{free_ports}",
        parameters={"CREDITS": credits, "FREE_PORTS": free_ports},
        seed=23 + credits * free_ports,
    )
