import pytest

from test_bank import bank_sim


@pytest.mark.parametrize("size", ["small4", "full"])
def test_bank_intake(size, monkeypatch):
    bank_sim("tb_bank_intake", size, "atomic_slots_full", 5, monkeypatch)
