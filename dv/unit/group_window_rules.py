# ============================================================================
# group_window_rules.py  Group-window reference of 8- and 16-line banks
# ============================================================================

CHANNELS = 8
LINES_PER_GROUP = 4
WORD_SAMPLES = 8
WINDOW_WORDS = 3
GROUP_WINDOW_WORDS = 4
MAX_TAP_OFFSET = 20
READ_LAG = 272
FILL_LEAD = 8

# Written and overwritten limits of one word, in samples
LATEST_END = READ_LAG - 2
OVERWRITE_LAG = 264

# Group count and positive relative-delay bound of each line mode
GROUPS = {0: 1, 1: 2, 2: 4}
POSITIVE_BOUND = {1: 248, 2: 247, 4: 245}
NEGATIVE_BOUND = -248


def turn_group(sample, groups):
    """Group read in the slot of the request for this sample."""
    return (sample + READ_LAG - 1) % groups


def readable(word, sample, channel, resume=0):
    start = WORD_SAMPLES * word - channel
    if start + WORD_SAMPLES - 1 > sample + LATEST_END:
        return False
    if start < sample - OVERWRITE_LAG:
        return False
    return resume == 0 or start >= resume


def group_base(delays, group, channel):
    low = min(delays[LINES_PER_GROUP * group:LINES_PER_GROUP * (group + 1)])
    return (low - 1 + channel) // WORD_SAMPLES


class Window:
    def __init__(self):
        self.tracking = False
        self.base = 0
        self.held = 0
        # Word index at each position, None where nothing is held
        self.words = [None] * GROUP_WINDOW_WORDS

    def refill(self, base):
        self.base = base
        self.words = [None] * GROUP_WINDOW_WORDS
        self.held = 0
        if base == -1:
            self.words[0] = -1
            self.held = 1

    def advance(self):
        self.base += 1
        self.words = self.words[1:] + [None]
        self.held = max(self.held - 1, 0)

    def take(self, first, count):
        low = self.base + self.held
        if not first <= low < first + count:
            return
        top = min(GROUP_WINDOW_WORDS, first + count - self.base)
        for position in range(self.held, top):
            self.words[position] = self.base + position
        self.held = top


class Result:
    def __init__(self, request, groups):
        self.request = request
        self.fault = False
        self.issued = request.weight != 0
        self.bases = [None] * groups
        self.offsets = None
        self.windows = None
        self.read_first = None
        self.read_count = 0
        self.turn = turn_group(request.sample, groups)
        self.actions = [None] * groups
        self.held_before = [None] * groups
        self.held = [0] * groups


class GroupWindows:
    """Steps of a request of section Group windows of the sample buffer, for
    one slice in an 8- or 16-line bank."""

    def __init__(self, groups, resume=0):
        assert groups in (2, 4)
        self.groups = groups
        self.resume = resume
        self.windows = [[Window() for _ in range(groups)] for _ in range(CHANNELS)]
        self.reads = 0

    def step(self, request):
        c = request.channel
        n = request.sample
        windows = self.windows[c]
        result = Result(request, self.groups)

        if request.late:
            for window in windows:
                window.tracking = False
            result.fault = request.weight != 0
            return result

        # Step 1
        started = [False] * self.groups
        for g, window in enumerate(windows):
            if not window.tracking and (request.fill or request.weight != 0):
                window.tracking = True
                started[g] = True
        if not any(window.tracking for window in windows):
            return result

        # Steps 2 and 3
        for g, window in enumerate(windows):
            result.held_before[g] = window.held
            base = group_base(request.delays, g, c)
            if started[g] or base not in (window.base, window.base + 1):
                window.refill(base)
                result.actions[g] = "refill"
            elif base == window.base + 1:
                window.advance()
                result.actions[g] = "advance"
            else:
                result.actions[g] = "hold"

        # Step 4
        turn = windows[result.turn]
        first = turn.base + turn.held
        count = 0
        while count < min(WINDOW_WORDS, GROUP_WINDOW_WORDS - turn.held) and readable(
            first + count, n, c, self.resume
        ):
            count += 1
        result.read_first = first
        result.read_count = count
        self.reads += count

        # Step 5
        if count:
            for window in windows:
                window.take(first, count)

        # Step 6
        result.bases = [window.base for window in windows]
        result.held = [window.held for window in windows]
        if request.weight == 0:
            return result
        offsets = []
        for g, window in enumerate(windows):
            start = WORD_SAMPLES * window.base - c
            for line in range(LINES_PER_GROUP * g, LINES_PER_GROUP * (g + 1)):
                offsets.append(request.delays[line] - 1 - start)
            if window.held < WINDOW_WORDS:
                result.fault = True
        if any(o < 0 or o > MAX_TAP_OFFSET for o in offsets):
            result.fault = True
        result.offsets = offsets
        result.windows = [list(window.words[:WINDOW_WORDS]) for window in windows]
        return result


class Request:
    def __init__(self, sample, channel, delays, weight, fill, phases=None, window=1):
        self.sample = sample
        self.channel = channel
        self.delays = list(delays)
        self.weight = weight
        self.fill = fill
        self.phases = list(phases) if phases is not None else [0] * len(self.delays)
        self.window = window
        self.last = False
        self.late = False
        self.late_by = 0
        self.planned = None

    @property
    def key(self):
        return (self.sample, self.channel)


def window_samples(words, channel, samples):
    """Samples of positions 0 to 2 from their word indices, word -1 and
    samples before 0 reading as zero."""
    values = []
    for word in words:
        start = WORD_SAMPLES * word - channel
        for j in range(start, start + WORD_SAMPLES):
            values.append(samples[j] if 0 <= j < len(samples) else 0)
    return values
