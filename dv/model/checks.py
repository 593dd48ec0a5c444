# ============================================================================
# checks.py  Record check schedule and deadline outcome
# ============================================================================

from dataclasses import dataclass, replace

from .records import aperture_exists, rule_v11

# ============================================================================
# Check time
# ============================================================================

CHECK_BASE          = 188
CHECK_PRODUCT_OVER  = 468
CHECK_PRODUCT_UNDER = 472
PRODUCT_LIMIT       = 1 << 18
DEADLINE_PERIOD     = 240
CYCLES_PER_PERIOD   = 9
DEADLINE_CYCLES     = DEADLINE_PERIOD * CYCLES_PER_PERIOD
PREFETCH_BIND_LAG   = 3


def check_time(record, bank):
    """Cycles from the start of a record's check to its armed slot.

    Every record of an 8- or 16-line bank takes the longest four-line check. A
    bank that breaks V11 reads no record and gives None.
    """
    half = bank.channels // 2
    if bank.line_mode:
        return CHECK_PRODUCT_UNDER + half if rule_v11(record, bank, 0) else None
    if not aperture_exists(record, bank):
        return CHECK_BASE + half
    s4 = max(abs(s) for s in record.sine)
    if s4 * record.fnumber > PRODUCT_LIMIT:
        return CHECK_PRODUCT_OVER + half
    return CHECK_PRODUCT_UNDER + half


def longest_check(build):
    return CHECK_PRODUCT_UNDER + build.channels // 2


def latest_last_beat(build):
    """Cycles before the deadline tick of the latest last beat armed whatever the other slots do."""
    return 2 * longest_check(build)


def latest_idle_last_beat(check):
    """Cycles before the deadline tick of the latest last beat armed with the checker idle."""
    return check + 1


# ============================================================================
# Schedule
# ============================================================================


@dataclass
class RecordRead:
    """One record burst as seen at the read channel.

    ``bound`` is the first cycle in which the slot is bound to the newest
    window (None when it never is), ``dropped`` the cycle from which it is
    discarded or released unchecked. Both are derived from the triggers of
    ``check_schedule`` when left at None, which needs ``index`` and
    ``presented`` (the cycle in which the AR was first presented).
    """

    slot: int
    last_beat: int
    check: int
    bound: int = None
    dropped: int = None
    error: bool = False
    name: str = ""
    index: int = None
    presented: int = None


@dataclass
class Trigger:
    """An accepted trigger for transmit ``index`` in cycle ``cycle``."""

    cycle: int
    index: int
    deadline: int = None
    frame: int = 4096

    def wanted(self):
        return {(self.index + 1) % self.frame, (self.index + 2) % self.frame}


@dataclass
class Check:
    read: RecordRead
    start: int = None
    armed: int = None

    def in_time(self, deadline):
        return self.armed is not None and self.armed <= deadline


def _held(read, cycle):
    return read.bound is not None and read.bound <= cycle and (read.dropped is None or read.dropped > cycle)


def apply_triggers(reads, triggers):
    """Copies of the reads with the binding and discards of every trigger.

    A trigger binds the unheld read of its own record, a prefetch from
    cycle c + 3 or a demand read from the cycle it is presented. It discards
    every other unheld read presented before it that holds neither t + 1
    nor t + 2, whether it still fetches or waits for its check. The
    specification gives no cycle for the discard, so the model takes that
    of the prefetch binding. A bound read that has not started its check by
    the trigger's deadline is released unchecked.
    """
    reads = [replace(read) for read in reads]
    for trigger in sorted(triggers, key=lambda item: item.cycle):
        cycle = trigger.cycle
        live = [read for read in reads
                if not _held(read, cycle) and (read.dropped is None or read.dropped > cycle)]

        # Binding
        chosen = None
        prefetched = [read for read in live if read.index == trigger.index
                      and read.presented is not None and read.presented < cycle]
        if prefetched:
            chosen = prefetched[0]
            if chosen.bound is None:
                chosen.bound = cycle + PREFETCH_BIND_LAG
        else:
            demand = [read for read in reads if read.index == trigger.index
                      and read.presented is not None and read.presented >= cycle and read.bound is None]
            if demand:
                chosen = min(demand, key=lambda read: read.presented)
                chosen.bound = chosen.presented
        if chosen is not None and trigger.deadline is not None:
            chosen.dropped = trigger.deadline if chosen.dropped is None else min(chosen.dropped, trigger.deadline)

        # Discards
        discard = cycle + PREFETCH_BIND_LAG
        for read in live:
            if read is chosen or read.index in trigger.wanted():
                continue
            if read.presented is None or read.presented >= cycle:
                continue
            read.dropped = discard if read.dropped is None else min(read.dropped, discard)
    return reads


def check_schedule(reads, triggers=()):
    """Start and armed cycle of every read, one check at a time.

    A slot joins the queue in the cycle after its last beat. Whenever the
    checker is free it takes the waiting slot bound to the newest window,
    else the waiting slot with the lowest number. A burst with an error is
    armed in the cycle after its last beat without a check. A slot dropped
    before its check starts is never checked, and a started check runs to
    its end.
    """
    reads = apply_triggers(reads, triggers)
    checks = [Check(read) for read in reads]
    waiting = []
    for entry in checks:
        if entry.read.error:
            entry.armed = entry.read.last_beat + 1
        else:
            waiting.append(entry)

    free = None
    while waiting:
        earliest = min(entry.read.last_beat + 1 for entry in waiting)
        cycle = earliest if free is None else max(free, earliest)
        ready = [entry for entry in waiting if entry.read.last_beat + 1 <= cycle]
        live = [entry for entry in ready if entry.read.dropped is None or entry.read.dropped > cycle]
        for entry in ready:
            if entry not in live:
                waiting.remove(entry)
        if not live:
            continue
        bound = [entry for entry in live if entry.read.bound is not None and entry.read.bound <= cycle]
        if bound:
            chosen = max(bound, key=lambda entry: entry.read.bound)
        else:
            chosen = min(live, key=lambda entry: entry.read.slot)
        chosen.start = cycle
        chosen.armed = cycle + chosen.read.check
        free = chosen.armed
        waiting.remove(chosen)
    return checks


def armed_by_rule(last_beat, check, running=None):
    """Armed cycle of a bound record by the closed rule of the interface.

    ``running`` is (start, check time) of the check that runs in the cycle
    after the last beat, or None.
    """
    joined = last_beat + 1
    if running is not None:
        start, length = running
        if start <= joined <= start + length - 1:
            return start + length + check
    return joined + check
