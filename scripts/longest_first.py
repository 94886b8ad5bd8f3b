import csv
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

TIMES = Path(__file__).resolve().parent / "test_times.tsv"


def read_times():
    with open(TIMES, newline="") as handle:
        return {row["test"]: float(row["seconds"]) for row in csv.DictReader(handle, delimiter="\t")}


def pytest_collection_modifyitems(config, items):
    times = read_times()
    unknown = max(times.values(), default=0.0)  # a new test starts early, as if it were the longest

    # Tests on the top-level model wait for its build, so the unit benches go first and fill the other workers.
    items.sort(key=lambda item: ("sim_build" in getattr(item, "fixturenames", ()),
                                 -times.get(item.nodeid, unknown)))

    # xdist hands each worker two tests to start with. The first of each pair is one of the longest and the second
    # one of the shortest of the first tests handed out, so no worker starts on two long tests.
    workers = getattr(config, "workerinput", {}).get("workercount", 0)
    head = items[:2 * workers]
    pairs = [test for index in range(len(head) // 2) for test in (head[index], head[-1 - index])]
    items[:len(pairs)] = pairs


# TABLE FROM A RUN

def main(junit_files):
    times = {}
    for path in junit_files:
        for case in ElementTree.parse(path).iter("testcase"):
            path_name = case.get("classname", "").replace(".", "/") + ".py"
            times[f"{path_name}::{case.get('name')}"] = float(case.get("time", 0))
    writer = csv.writer(sys.stdout, delimiter="\t", lineterminator="\n")
    writer.writerow(["test", "seconds"])
    for test, seconds in sorted(times.items(), key=lambda item: -item[1]):
        writer.writerow([test, f"{seconds:.0f}"])


if __name__ == "__main__":
    main(sys.argv[1:])
