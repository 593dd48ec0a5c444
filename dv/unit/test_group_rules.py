# ============================================================================
# test_group_rules.py  Group-window rules against their stated bounds
# ============================================================================

# These tests run the reference of the group windows alone, with no
# simulator. They check that the steps of a request deliver the bounds, fill
# and read counts that the specification derives from them.

import random

import pytest

from group_window_rules import (
    CHANNELS,
    FILL_LEAD,
    LINES_PER_GROUP,
    NEGATIVE_BOUND,
    POSITIVE_BOUND,
    WORD_SAMPLES,
    GroupWindows,
    Request,
    turn_group,
)

WAKE = 300
LENGTH = 400
SPREAD = 13


def constant_requests(groups, relative, edge_group=None, wake=WAKE, length=LENGTH, first_weight=16):
    """Every line of one group at one relative delay. The other groups lie
    at least five words lower, so no read is shared with them. Without an
    edge group every line takes the delay."""
    group_relative = [relative] * groups
    if edge_group is not None:
        group_relative = [relative - 40 - 9 * g for g in range(groups)]
        group_relative[edge_group] = relative
    requests = []
    for n in range(wake, wake + length):
        for c in range(CHANNELS):
            first = wake + first_weight + c
            fill = n >= first - FILL_LEAD
            weight = 1000 + c if n >= first else 0
            delays = [n + group_relative[line // LINES_PER_GROUP] for line in range(LINES_PER_GROUP * groups)]
            requests.append(Request(n, c, delays, weight, fill))
    return requests


def tracking_requests(rng, groups, wake=WAKE, length=LENGTH):
    """Delays that step by zero or one sample per sample inside the bounds,
    with a group spread of up to 13 samples."""
    lines = LINES_PER_GROUP * groups
    high = POSITIVE_BOUND[groups]
    spreads = [[rng.randrange(SPREAD + 1) for _ in range(lines)] for _ in range(CHANNELS)]
    for c in range(CHANNELS):
        for g in range(groups):
            spreads[c][LINES_PER_GROUP * g + rng.randrange(LINES_PER_GROUP)] = 0
    relative = [rng.randrange(NEGATIVE_BOUND + 20, high - SPREAD) for _ in range(CHANNELS)]
    first = [wake + 16 + rng.randrange(4) for _ in range(CHANNELS)]
    requests = []
    for n in range(wake, wake + length):
        for c in range(CHANNELS):
            if n > wake and rng.random() < 0.3 and relative[c] > NEGATIVE_BOUND:
                relative[c] -= 1
            fill = n >= first[c] - FILL_LEAD
            weight = rng.randrange(1, 1 << 15) if n >= first[c] else 0
            delays = [n + relative[c] + d for d in spreads[c]]
            requests.append(Request(n, c, delays, weight, fill))
    return requests


def run(groups, requests, resume=0):
    model = GroupWindows(groups, resume)
    return model, [model.step(r) for r in requests]


def weighted_faults(results):
    return [(r.request.sample, r.request.channel) for r in results if r.issued and r.fault]


def check_windows(results):
    """Positions 0 to 2 of an unfaulted sample hold words b to b + 2."""
    for result in results:
        if not result.issued or result.fault:
            continue
        for base, words in zip(result.bases, result.windows):
            assert words == [base, base + 1, base + 2], (
                f"sample {result.request.sample} channel {result.request.channel}: words {words}, base {base}"
            )
        assert all(0 <= o <= 20 for o in result.offsets)


EDGE_CASES = [(2, g) for g in range(2)] + [(4, g) for g in range(4)]


@pytest.mark.parametrize("groups,edge_group", EDGE_CASES)
def test_positive_bound_reached(groups, edge_group):
    _, results = run(groups, constant_requests(groups, POSITIVE_BOUND[groups], edge_group))
    assert sum(r.issued for r in results) > 0
    assert weighted_faults(results) == []
    check_windows(results)


@pytest.mark.parametrize("groups,edge_group", EDGE_CASES)
def test_positive_bound_exceeded(groups, edge_group):
    """One sample beyond the bound faults the channels whose advance falls
    in a turn of another group."""
    _, results = run(groups, constant_requests(groups, POSITIVE_BOUND[groups] + 1, edge_group))
    channels = {c for _, c in weighted_faults(results)}
    assert channels, "one sample beyond the bound is never faulted"
    assert len(channels) < CHANNELS


@pytest.mark.parametrize("groups", [2, 4])
def test_shared_reads_at_equal_delays(groups):
    """With every line at one delay the groups share every read, so even the
    bound of four lines is met."""
    _, results = run(groups, constant_requests(groups, POSITIVE_BOUND[1]))
    assert weighted_faults(results) == []
    check_windows(results)


@pytest.mark.parametrize("groups", [2, 4])
def test_negative_bound(groups):
    _, results = run(groups, constant_requests(groups, NEGATIVE_BOUND + 40 + 9 * (groups - 1), 0))
    assert weighted_faults(results) == []
    check_windows(results)
    _, results = run(groups, constant_requests(groups, NEGATIVE_BOUND))
    assert sum(r.issued for r in results) > 0
    assert weighted_faults(results) == []
    check_windows(results)


@pytest.mark.parametrize("groups", [2, 4])
@pytest.mark.parametrize("seed", [1, 2, 3])
def test_tracking_inside_bounds(groups, seed):
    rng = random.Random(20261221 + 97 * seed + groups)
    _, results = run(groups, tracking_requests(rng, groups))
    assert weighted_faults(results) == []
    check_windows(results)

    # The next word is held at every advance after the first weight
    phases = set()
    for result in results:
        if not result.issued:
            continue
        for g, action in enumerate(result.actions):
            if action == "advance":
                assert result.held_before[g] == 4, (
                    f"sample {result.request.sample} channel {result.request.channel} group {g}: "
                    f"{result.held_before[g]} words held before the advance"
                )
                phases.add((g, (turn_group(result.request.sample, groups) - g) % groups))
    assert phases == {(g, p) for g in range(groups) for p in range(groups)}, f"turn phases {sorted(phases)}"


@pytest.mark.parametrize("groups", [2, 4])
def test_fill_ahead_of_first_weight(groups):
    """Each channel refills exactly FILL_LEAD samples before its first
    weight, at the positive bound, and is complete by then."""
    _, results = run(groups, constant_requests(groups, POSITIVE_BOUND[groups]))
    for c in range(CHANNELS):
        own = [r for r in results if r.request.channel == c]
        refills = [r.request.sample for r in own if "refill" in r.actions]
        first = min(r.request.sample for r in own if r.issued)
        assert refills == [first - FILL_LEAD], f"channel {c}: refills {refills}, first weight {first}"


@pytest.mark.parametrize("groups", [2, 4])
def test_fill_at_wake_zero(groups):
    """At sample 0 every line has one delay, so the groups share their
    reads and every window is complete from sample 1 on."""
    rng = random.Random(20261221 + groups)
    lines = LINES_PER_GROUP * groups
    rates = [[rng.choice((0, 1)) for _ in range(lines)] for _ in range(CHANNELS)]
    requests = []
    for n in range(0, 64):
        for c in range(CHANNELS):
            delays = [12 + min(n * rates[c][line] // 2, SPREAD) for line in range(lines)]
            requests.append(Request(n, c, delays, 500 if n >= 1 + c % 7 else 0, True))
    _, results = run(groups, requests)
    for result in results:
        if result.request.sample >= 1:
            assert min(result.held) >= 3, f"sample {result.request.sample}: held {result.held}"
    assert weighted_faults(results) == []
    check_windows(results)
    reads_at_zero = [r.read_count for r in results if r.request.sample == 0]
    assert all(count == 3 for count in reads_at_zero)


@pytest.mark.parametrize("groups", [2, 4])
def test_refill_after_late_request(groups):
    requests = constant_requests(groups, POSITIVE_BOUND[groups])
    target = next(r for r in requests if r.sample == WAKE + 100 and r.channel == 3)
    target.late = True
    _, results = run(groups, requests)
    faults = [s for s, c in weighted_faults(results) if c == 3]
    assert faults and faults[0] == WAKE + 100
    assert all(s < WAKE + 100 + 2 * groups for s in faults), f"faults after the late request {faults}"
    after = [r for r in results if r.request.channel == 3 and r.request.sample == WAKE + 101]
    assert after[0].actions == ["refill"] * groups
    others = [(s, c) for s, c in weighted_faults(results) if c != 3]
    assert others == []


@pytest.mark.parametrize("groups", [2, 4])
def test_reads_per_sample(groups):
    """Reads per channel and sample without refills stay at or below one
    word per group and base advance."""
    rng = random.Random(20261221 + 7 * groups)
    model, results = run(groups, tracking_requests(rng, groups, length=WORD_SAMPLES * 50))
    steady = [r for r in results if r.request.sample >= WAKE + 40 and "refill" not in r.actions]
    reads = sum(r.read_count for r in steady)
    assert reads / len(steady) <= groups / WORD_SAMPLES
