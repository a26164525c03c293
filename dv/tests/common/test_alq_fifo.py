import pytest
from sim_util import run_sim


@pytest.mark.parametrize(
    "depth, width, fall_through",
    [(4, 8, 0), (3, 5, 1), (1, 16, 0), (1, 4, 1), (8, 32, 1)],
)
def test_alq_fifo(depth, width, fall_through):
    run_sim(
        toplevel="alq_fifo",
        test_module="tb_alq_fifo",
        build_dir=f"build/common/alq_fifo_{depth}_{width}_{fall_through}",
        parameters={"DEPTH": depth, "WIDTH": width, "FALL_THROUGH": fall_through},
        seed=depth * 100 + width,
    )
