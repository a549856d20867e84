from dataclasses import dataclass, field

ADC_MASK = 0xFFF
COUNT_MAX = 0xFFFF


# TEST PATTERN
@dataclass
class LaneFaults:
    """Faults of one lane, periods counted like the ramp's first period."""
    error: set = field(default_factory=set)  # one code one too high, the ramp goes on
    skip: set = field(default_factory=set)  # one code left out
    repeat: set = field(default_factory=set)  # the previous code sent again
    stuck: list = field(default_factory=list)  # (bit, value, first, last)


def lane_codes(start, channel, first, periods, faults=None, gaps=()):
    """Codes of one lane in periods first .. first + periods - 1.

    The deserializer's pattern counts up by one per sample, modulo 4,096, from
    start + channel in the first period. A period in gaps has no strobe, so it has no
    code (None) and the pattern does not move.
    """
    faults = faults or LaneFaults()
    codes = []
    counter = (start + channel) & ADC_MASK
    for period in range(first, first + periods):
        if period in gaps:
            codes.append(None)
            continue
        step = 1
        code = counter
        if period in faults.skip:
            code, step = counter + 1, 2
        elif period in faults.repeat:
            code, step = counter - 1, 0
        elif period in faults.error:
            code = counter + 1
        code &= ADC_MASK
        for bit, value, stuck_first, stuck_last in faults.stuck:
            if stuck_first <= period <= stuck_last:
                code = (code & ~(1 << bit)) | (value << bit)
        codes.append(code)
        counter = (counter + step) & ADC_MASK
    return codes


# CHECKER
def check(codes, enabled, resets=()):
    """Error count and fail bit of one lane after the codes, one per phase-0 cycle.

    enabled[i] is the enable sampled with codes[i], a code of None is a missing strobe,
    and a reset before cycle i (i in resets) clears the checker. The rule is the ingest's: the first enabled cycle after a disabled one
    clears the count and loads the reference, later enabled cycles compare with the
    reference plus one, a disabled cycle invalidates the reference.
    """
    count = 0
    fail = False
    reference = None
    previous = False
    for i, (code, enable) in enumerate(zip(codes, enabled)):
        if i in resets:
            count, fail, reference, previous = 0, False, None, False
        if not enable:
            reference = None
        elif not previous:
            count, fail = 0, False
            reference = code
        elif code is not None:
            if reference is not None and code != (reference + 1) & ADC_MASK:
                count = min(count + 1, COUNT_MAX)
                fail = True
            reference = code
        previous = enable
    return count, fail
