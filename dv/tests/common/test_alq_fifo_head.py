import pytest
from sim_util import run_sim


@pytest.mark.parametrize("depth, width", [(2, 1), (6, 5), (4, 16)])
def test_alq_fifo_head(depth, width):
    run_sim(
        toplevel="alq_fifo_head",
        test_module="tb_alq_fifo_head",
        build_dir=f"build/common/alq_fifo_head_{depth}_{width}",
        parameters={"DEPTH": depth, "WIDTH": width},
        seed=depth * 10 + width,
    )
