import pytest

from test_bank import bank_sim


@pytest.mark.parametrize("size", ["small4", "full"])
def test_bank_snoop_ports(size, monkeypatch):
    bank_sim("tb_bank_snoop_ports", size, "snoop_held_at_one_sharer", 9, monkeypatch)
