# ============================================================================
# test_stop_monitor.py  Run counting of the cascade stop monitor
# ============================================================================

from tb.stop_monitor import StopRuns


def feed(runs, samples):
    for cycle, (stops, valids) in enumerate(samples):
        runs.sample(cycle, 0, stops, valids)


def test_held_run_needs_valid():
    runs = StopRuns("chain", 2)
    feed(runs, [([1, 1], [1, 0]), ([1, 1], [1, 0]), ([1, 0], [0, 0]), ([1, 1], [1, 1])])
    assert runs.longest == [2, 1]
    assert runs.held == [3, 1]
    assert runs.raw == [4, 3]
    assert runs.first == [0, 3]


def test_longest_run_is_kept():
    runs = StopRuns("handover", 1)
    pattern = [1, 1, 1, 0, 1, 1, 1, 1, 1, 0, 1]
    feed(runs, [([stop], [1]) for stop in pattern])
    assert runs.longest == [5]
    assert runs.held == [9]


def test_offset_and_unknown_values():
    runs = StopRuns("engine", 3)
    runs.sample(0, 1, [None, 1], [1, None])
    runs.sample(1, 1, [1, 1], [1, 1])
    assert runs.longest == [0, 1, 1]
    assert runs.raw == [0, 1, 2]


def test_first_runs_are_kept():
    runs = StopRuns("handover", 1)
    pattern = [0, 1, 1, 0, 0, 1, 0, 1, 1, 1, 0, 1, 0, 1, 1]
    feed(runs, [([stop], [1]) for stop in pattern])
    assert runs.kept == [[[1, 2], [5, 1], [7, 3], [11, 1]]]
