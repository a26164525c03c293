import sys
from pathlib import Path

# tests import the harness as a top-level module
sys.path.insert(0, str(Path(__file__).resolve().parent))

TOP_TESTS = "dv/tests/top/test_top.py::"


def pytest_configure(config):
    # workers take two tests at a time, so that the order below puts each top-level group on a worker of its own
    if getattr(config.option, "maxschedchunk", 0) is None:
        config.option.maxschedchunk = 1


def pytest_collection_modifyitems(items):
    # The first case of each top-level group builds the block or waits for that build, the
    # longest in the suite, and then runs the group. Those cases go first, one per worker with
    # a short test behind each, and the other cases of a group, which only read its results,
    # go last.
    leaders = []
    followers = []
    others = []
    groups = set()
    for item in items:
        if not item.nodeid.startswith(TOP_TESTS):
            others.append(item)
        elif item.callspec.params["group"] in groups:
            followers.append(item)
        else:
            groups.add(item.callspec.params["group"])
            leaders.append(item)

    ordered = []
    for leader in leaders:
        ordered.append(leader)
        if others:
            ordered.append(others.pop(0))
    items[:] = ordered + others + followers
