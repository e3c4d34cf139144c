import os
from pathlib import Path

DURATIONS = Path(__file__).resolve().parent / "durations.csv"


def pytest_addoption(parser):
    parser.addoption("--record-durations", action="store_true",
                     help=f"rewrite {DURATIONS.name} from the times of this run")


def measured():
    if not DURATIONS.is_file():
        return {}
    times = {}
    for line in DURATIONS.read_text().splitlines()[1:]:
        nodeid, _, seconds = line.rpartition(",")
        times[nodeid] = float(seconds)
    return times


# LONGEST FIRST
# xdist hands out entries in collection order, so a long entry collected last
# leaves the other workers idle at the end. Entries are sorted by their
# measured time, and an entry without one goes first because it may be long.
# A mutant run keeps the order of its row, because it stops at the first kill.
def pytest_collection_modifyitems(session, config, items):
    if os.environ.get("MFL_FAIL_FAST") == "1":
        return
    times = measured()
    items.sort(key=lambda item: -times.get(item.nodeid, float("inf")))


# RECORDED TIMES
# Setup, call and teardown add up, so that the entry that builds a shared
# simulator carries its build time.
recorded = {}


def pytest_runtest_logreport(report):
    recorded[report.nodeid] = recorded.get(report.nodeid, 0.0) + report.duration


def pytest_sessionfinish(session):
    config = session.config
    if not config.getoption("--record-durations") or hasattr(config, "workerinput"):
        return
    times = measured()
    times.update(recorded)
    rows = sorted(times.items(), key=lambda entry: (-entry[1], entry[0]))
    DURATIONS.write_text("nodeid,seconds\n" + "".join(f"{nodeid},{seconds:.1f}\n" for nodeid, seconds in rows))
