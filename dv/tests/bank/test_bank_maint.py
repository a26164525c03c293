import pytest

from test_bank import bank_sim

CASES = [
    "maint_by_address",
    "maint_by_set_way",
    "maint_invalid_way_and_miss",
    "maint_active_transaction",
    "maint_victim_buffer",
    "maint_meets_traffic",
    "maint_write_error",
    "maint_alternates_with_requests",
    "way_masks_rewritten_under_traffic",
    "invalidate_meets_confined_misses",
    "back_invalidate_meets_confined_miss",
]


@pytest.mark.parametrize("case", CASES)
def test_bank_maint(case, monkeypatch):
    bank_sim("tb_bank_maint", "small4", case, 5, monkeypatch)
