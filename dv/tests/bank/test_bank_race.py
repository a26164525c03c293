import pytest

from test_bank import bank_sim

CASES = [
    "line_operation_meets_load",
    "way_operation_meets_load",
    "set_fill_evicts_nothing",
]


@pytest.mark.parametrize("size", ["small4", "full"])
@pytest.mark.parametrize("case", CASES)
def test_bank_race(case, size, monkeypatch):
    bank_sim("tb_bank_race", size, case, 6, monkeypatch)


# a miss at P2 behind a WriteBack hit at P3 needs a third way to evict
@pytest.mark.parametrize("case", ["writeback_ahead_keeps_free_way"])
def test_bank_race_full(case, monkeypatch):
    bank_sim("tb_bank_race", "full", case, 6, monkeypatch)
