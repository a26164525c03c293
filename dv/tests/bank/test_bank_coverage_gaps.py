import pytest
from test_bank import bank_sim

# directed cases for cover points that the other bank tests leave unhit
CASES = [("atomic_spaced_chains", "small4"), ("atomic_spaced_chains", "full")]


@pytest.mark.parametrize("case, size", CASES)
def test_bank_coverage_gaps(case, size, monkeypatch):
    bank_sim("tb_bank_coverage_gaps", size, case, 5, monkeypatch)
