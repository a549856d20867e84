import csv
import math
import re
import shutil
import subprocess
import sys
from pathlib import Path

import toplib as t
from lbf_model import packets
from lbf_model import selftest as model

SELFTEST_STATUS = 0x058
SELFTEST_SIGNATURE = 0x05C
DEAD_MASK = 0x080
LANE_OFFSET = 0x100
CTRL_SELFTEST = 1 << 2
IRQ_SELFTEST_DONE = 1 << 10
RUNNING, DONE, PASS, FAIL, TIMEOUT = 1, 2, 4, 8, 16
RESULT = DONE | PASS | FAIL | RUNNING | TIMEOUT
IRQ_FROZEN = 1 << 5
BUGS = t.ROOT / "dv" / "selftest_bugs.tsv"
PROVED = t.ROOT / "dv" / "selftest_proofs" / "proofs.tsv"
BUG_FIELDS = ["id", "file", "line", "old", "new", "fault"]
FRONT_END = ("rtl/lbf_delaygen.sv", "rtl/lbf_dg_base.sv", "rtl/lbf_dg_init.sv",
             "rtl/lbf_dg_isqrt.sv", "rtl/lbf_dg_tracker.sv", "rtl/lbf_apod.sv",
             "rtl/lbf_apod_init.sv", "rtl/lbf_apod_lookup.sv", "rtl/lbf_apod_pair.sv",
             "rtl/lbf_chbuf.sv", "rtl/lbf_chbuf_group.sv", "rtl/lbf_chbuf_window.sv")
DRAW_SEED = 20261221
LINE_PERIODS = 4096 + 16  # lead-in and the time-out of the test line


def signature(channels):
    return model.signature(model.test_line(channels)[1])


def passed(s, channels, enabled=False):
    """Wait for the result and check a pass with the model's signature."""
    s.poll(SELFTEST_STATUS, DONE, DONE)
    s.reg_read(SELFTEST_STATUS, DONE | PASS, RESULT)
    s.reg_read(SELFTEST_SIGNATURE, signature(channels))
    s.reg_read(t.IRQ_RAW, IRQ_SELFTEST_DONE, IRQ_SELFTEST_DONE)
    if enabled:
        s.reg_read(t.IRQ_STATUS, IRQ_SELFTEST_DONE, IRQ_SELFTEST_DONE)
    s.reg_write(t.IRQ_RAW, IRQ_SELFTEST_DONE)


def idle_expect(work, channels):
    """No packet at all: the test line never reaches the output."""
    t.phantom.write_adc(work / "adc.txt", t.random_adc(4, channels, seed=1))
    t.save_expect(work, num_channels=channels, adc="adc.txt", banks={}, lines=[])


# CASES
def power_on(work, channels):
    """The power-on test on the default state, with a sink that is never ready."""
    s = t.Script()
    s("sink 0 1")
    s.reg_write(t.IRQ_ENABLE, IRQ_SELFTEST_DONE)
    s("wait_irq")
    passed(s, channels, enabled=True)
    s.reg_read(t.IRQ_STATUS, 0, IRQ_SELFTEST_DONE)
    s.reg_read(t.GENERATION, 0)
    s.reg_read(t.STATUS, 0, 0xFF)
    for counter in (t.FIRE_REFUSED, t.FIRE_DROPPED, t.LINES_DROPPED, 0x03C, t.TRACKING_FAULTS):
        s.reg_read(counter, 0)
    s.write(work / "script.txt")
    idle_expect(work, channels)
    return ["post_en=1"]


def request(work, channels):
    """A requested test with masked elements, lane offsets, generation 7, lines in flight
    and lost lines pending, and fires while it runs."""
    bank = t.scan_bank(channels, num_lines=4, num_samples=512, decimation=1)
    dead_mask = (1 << 3) | (1 << 10)
    offsets = [((37 * c) % 201) - 100 for c in range(channels)]
    first = (100, 0)
    in_flight = (2200, 1)
    header = t.header_period(in_flight[0], 0)
    drops = [(header + 40, 200), (header + 50, 201)]  # index past NUM_LINES
    request_period = header + 100
    refused = [(request_period + 600, 2), (request_period + 1400, 3)]
    last = (request_period + LINE_PERIODS + 600, 2)

    codes = t.random_adc(last[0] + 1600, channels, seed=17, spread=900)
    samples = t.frontend.ingest(codes, offsets, dead_mask)
    peak = 1
    for period, line in (first, in_flight, last):
        expect = t.lines.run_line(bank, line, samples, period, dead_mask=dead_mask)
        peak = max(peak, int(abs(expect.iq.real).max()), int(abs(expect.iq.imag).max()))
    bank.output_shift = max(0, math.ceil(math.log2(peak / (0.5 * 32767))))
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, IRQ_SELFTEST_DONE | t.IRQ_LINE_DROP)
    s.reg_write(DEAD_MASK, dead_mask)
    for c in range(channels):
        s.reg_write(LANE_OFFSET + 4 * c, offsets[c])

    # Generation 7: the two physical banks take turns, each loaded once
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("load_bank bank_a.txt")
    for generation in range(2, 8):
        s.commit(bank.crc(), generation)

    s("sink 70 3")
    s("adc adc.txt")
    for period, line in [first, in_flight] + drops + refused + [last]:
        s.fire(period, line)

    # The request waits for the line in flight and refuses every fire from then on
    s(f"wait_until {request_period}")
    s.reg_write(t.CTRL, CTRL_SELFTEST)
    s.reg_read(SELFTEST_STATUS, RUNNING, RESULT)
    s.reg_read(t.FIRE_DROPPED, 2)
    s.reg_read(t.LAST_DROP, drops[-1][1], 0xFF)
    s.reg_write(t.CTRL, CTRL_SELFTEST)  # ignored while the test waits
    passed(s, channels)
    s(f"wait_until {refused[-1][0] + 10}")
    s.reg_read(SELFTEST_STATUS, DONE | PASS, RESULT)
    s.reg_read(t.FIRE_REFUSED, len(refused))
    s.reg_read(t.FIRE_DROPPED, len(drops))
    s.reg_read(t.LAST_DROP, drops[-1][1], 0xFF)
    s.reg_read(t.LINES_DROPPED, 0)
    s.reg_read(t.GENERATION, 7)
    s.reg_read(t.TRACKING_FAULTS, 0)

    # The next real line reports the two lost lines
    s("wait_packets 3")
    s.reg_read(t.FIRE_REFUSED, len(refused))
    s.reg_read(t.FIRE_DROPPED, len(drops))
    s.write(work / "script.txt")

    lines = [dict(period=first[0], line=first[1], generation=7, dropped_before=0),
             dict(period=in_flight[0], line=in_flight[1], generation=7, dropped_before=0),
             dict(period=last[0], line=last[1], generation=7, dropped_before=len(drops))]
    lines += [dict(period=p, line=l, outcome="absent") for p, l in drops + refused]
    t.save_expect(work, num_channels=channels, adc="adc.txt", banks={"7": "bank_a.txt"},
                  lines=lines, offsets=offsets, dead_mask=dead_mask)
    return [f"request in period {request_period}, fires refused at "
            f"{[p for p, _ in refused]}, lines dropped at {[p for p, _ in drops]}"]


def commit_freeze(work, channels):
    """A commit requested in the same write as a test while a line is in flight, a fire
    during the test, and a test while frozen."""
    bank = t.scan_bank(channels, num_lines=4, num_samples=512, decimation=1)
    in_flight = (100, 1)
    request_period = in_flight[0] + 300
    refused = (request_period + 1500, 2)
    after = (request_period + LINE_PERIODS + 600, 3)
    codes = t.random_adc(after[0] + 1600, channels, seed=23, spread=900)
    bank.output_shift = t.fit_output_shift(bank, codes, [in_flight, after])
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, IRQ_SELFTEST_DONE)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("load_bank bank_a.txt")
    s("sink 60 5")
    s("adc adc.txt")
    for period, line in (in_flight, refused, after):
        s.fire(period, line)

    # Both requests in one write while the line is in flight
    s(f"wait_until {request_period}")
    s.reg_write(t.CRC_EXPECTED, bank.crc())
    s.reg_write(t.CTRL, CTRL_SELFTEST | t.CTRL_COMMIT)
    s.reg_read(SELFTEST_STATUS, RUNNING, RESULT)
    passed(s, channels)
    s.poll(t.GENERATION, 2, 0xFFFF)
    s(f"wait_until {refused[0] + 10}")
    s.reg_read(t.FIRE_REFUSED, 1)
    s.reg_read(t.FIRE_DROPPED, 0)
    s("wait_packets 2")

    # A test while frozen leaves the block frozen
    s.reg_write(t.CTRL, t.CTRL_FREEZE)
    s.poll(t.STATUS, t.STATUS_FROZEN, t.STATUS_FROZEN)
    s.reg_write(t.CTRL, t.CTRL_FREEZE | CTRL_SELFTEST)
    passed(s, channels)
    s.reg_read(t.STATUS, t.STATUS_FROZEN, t.STATUS_FROZEN | t.STATUS_FREEZING)
    s.reg_read(t.CTRL, t.CTRL_FREEZE)
    s.reg_read(t.GENERATION, 2)
    s.write(work / "script.txt")

    lines = [dict(period=in_flight[0], line=in_flight[1], generation=1),
             dict(period=refused[0], line=refused[1], outcome="absent"),
             dict(period=after[0], line=after[1], generation=2)]
    t.save_expect(work, num_channels=channels, adc="adc.txt",
                  banks={"1": "bank_a.txt", "2": "bank_a.txt"}, lines=lines)
    return [f"self-test and commit requested in period {request_period}"]


def reset(work, channels):
    """Reset in the middle of a test, with and without the strap, and a read in the first
    cycle after each reset."""
    s = t.Script()
    s("sink 100 1")
    passed(s, channels)

    # Reset in mid-test with the strap high: the test runs again
    s.reg_write(t.CTRL, CTRL_SELFTEST)
    s.reg_read(SELFTEST_STATUS, RUNNING, RESULT)
    s("wait 500")
    s.reg_read(SELFTEST_STATUS, RUNNING, RESULT)
    s("reset 20")
    s.reg_read(SELFTEST_SIGNATURE, 0)
    s.reg_read(SELFTEST_STATUS, 0, DONE | PASS | FAIL)
    s.reg_read(t.IRQ_RAW, 0)
    passed(s, channels)

    # Reset in mid-test with the strap low: no test until one is requested
    s.reg_write(t.CTRL, CTRL_SELFTEST)
    s("wait 700")
    s("post_en 0")
    s("reset 20")
    s.reg_read(SELFTEST_STATUS, 0)
    s.reg_read(SELFTEST_SIGNATURE, 0)
    s.reg_read(t.CTRL, 0)
    s("wait 2000")
    s.reg_read(SELFTEST_STATUS, 0)
    s.reg_read(t.IRQ_RAW, 0)
    s.reg_write(t.CTRL, CTRL_SELFTEST)
    passed(s, channels)
    s.write(work / "script.txt")
    idle_expect(work, channels)
    return ["reset at 500 and 700 periods into a test"]


def timeout(work, channels):
    """Two test lines that cannot finish, because iq_valid into the packer is forced low
    before the first sample and after the fifth, each followed by a normal line. A freeze
    after the second completes once that line has left, so no slot stays held."""
    bank = t.scan_bank(channels, num_lines=4, num_samples=512, decimation=1)
    first_request = 100
    second_request = first_request + LINE_PERIODS + 2400
    taken = 5  # test line samples the packer takes before the force
    codes = t.random_adc(second_request + LINE_PERIODS + 3000, channels, seed=41, spread=900)
    bank.output_shift = t.fit_output_shift(bank, codes, [(first_request + LINE_PERIODS, 0)])
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)
    _, beats = model.test_line(channels)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, IRQ_SELFTEST_DONE | IRQ_FROZEN | t.IRQ_LINE_DROP)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("sink 60 7")
    s("adc adc.txt")

    for request, cut, line in ((first_request, 0, 0), (second_request, taken, 1)):
        s(f"wait_until {request}")
        s(f"iq_valid_cut {cut}")
        s.reg_write(t.CTRL, CTRL_SELFTEST)
        s.reg_read(SELFTEST_STATUS, RUNNING, RESULT)
        s.poll(SELFTEST_STATUS, DONE, DONE)
        s("iq_valid_release")
        s(f"fire_after 1 {line}")
        if line == 1:
            s.reg_write(t.CTRL, t.CTRL_FREEZE)
        s.reg_read(SELFTEST_STATUS, DONE | FAIL | TIMEOUT, RESULT)
        s.reg_read(SELFTEST_SIGNATURE, model.signature(beats[:2 + 2 * cut]) if cut else 0)
        s.reg_read(t.IRQ_RAW, IRQ_SELFTEST_DONE, IRQ_SELFTEST_DONE)
        s.reg_write(t.IRQ_RAW, IRQ_SELFTEST_DONE)
        s.reg_read(t.FIRE_REFUSED, 0)

    # The freeze waits for the normal line only
    s.poll(t.STATUS, t.STATUS_FROZEN, t.STATUS_FROZEN)
    s("wait_packets 2")
    s.reg_read(t.IRQ_RAW, IRQ_FROZEN, IRQ_FROZEN | t.IRQ_LINE_DROP)
    s.reg_write(t.CTRL, 0)
    for counter in (t.FIRE_REFUSED, t.FIRE_DROPPED, t.LINES_DROPPED, t.TRACKING_FAULTS):
        s.reg_read(counter, 0)
    s.reg_read(t.GENERATION, 1)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=channels, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[], dynamic=dict(generation=1, lines=2, dropped_before=[0, 0]))
    return [f"iq_valid forced low before the first sample and after sample {taken} of the "
            f"test line, requests in periods {first_request} and {second_request}"]


def request_fire(work, channels):
    """Fires in and next to the request cycle: admitted and waited for, refused for
    reason 1 one cycle later, and dropped by rule 2 and reported."""
    bank = t.scan_bank(channels, num_lines=4, num_samples=512, decimation=1)
    first = 100
    codes = t.random_adc(first + 3 * LINE_PERIODS, channels, seed=43, spread=900)
    bank.output_shift = t.fit_output_shift(bank, codes, [(first, 0), (first + 5000, 2)])
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s.reg_write(t.IRQ_ENABLE, IRQ_SELFTEST_DONE | t.IRQ_LINE_DROP)
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("sink 60 11")
    s("adc adc.txt")
    s(f"wait_until {first}")

    # A read before each request keeps the write back to back with it, so fire_after 3
    # lands in the cycle after the write's last access cycle, the request cycle.
    cases = ((0, 1, 0), (1, 2, 1), (200, 1, 2))  # line, cycles after the write, drops
    for line, delay, _ in cases:
        s.reg_read(t.ID, t.ID_VALUE)
        s(f"fire_after {delay + 2} {line}")
        s.reg_write(t.CTRL, CTRL_SELFTEST)
        s.reg_read(SELFTEST_STATUS, RUNNING, RESULT)
        passed(s, channels)
        if line == 0:
            s("wait_packets 1")
            s.reg_read(t.FIRE_REFUSED, 0)
            s.reg_read(t.FIRE_DROPPED, 0)
        elif line == 1:
            s.reg_read(t.FIRE_REFUSED, 1)
            s.reg_read(t.FIRE_DROPPED, 0)
            s.reg_read(t.IRQ_RAW, 0, t.IRQ_LINE_DROP)
        else:
            s.reg_read(t.FIRE_REFUSED, 1)
            s.reg_read(t.FIRE_DROPPED, 1)
            s.reg_read(t.LAST_DROP, line, 0xFF)
            s.reg_read(t.IRQ_RAW, t.IRQ_LINE_DROP, t.IRQ_LINE_DROP)

    # The next real line reports the dropped one
    s("fire_after 1 2")
    s("wait_packets 2")
    s.reg_read(t.FIRE_DROPPED, 1)
    s.write(work / "script.txt")

    t.save_expect(work, num_channels=channels, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[], dynamic=dict(generation=1, lines=2, dropped_before=[0, 1],
                                         absent=[1, 200]),
                  request_fires=[[line, delay] for line, delay, _ in cases])
    return ["fires in the request cycle (admitted, dropped by rule 2) and one cycle later"]


def echo_stuck(work, channels, lane, bit, value):
    """The power-on test with one echo bit held, which must fail with the signature the
    model gives for that echo."""
    _, beats = model.test_line(channels, model.stuck_echo(channels, lane, bit, value))
    expected = model.signature(beats)
    if expected == signature(channels):
        sys.exit(f"lane {lane} bit {bit} at {value} leaves the signature unchanged")
    s = t.Script()
    s("sink 100 1")
    s.poll(SELFTEST_STATUS, DONE, DONE)
    s.reg_read(SELFTEST_STATUS, DONE | FAIL, RESULT)
    s.reg_read(SELFTEST_SIGNATURE, expected)
    s.reg_read(t.IRQ_RAW, IRQ_SELFTEST_DONE, IRQ_SELFTEST_DONE)
    s.write(work / "script.txt")
    t.phantom.write_adc(work / "adc.txt", t.random_adc(4, channels, seed=1))
    t.save_expect(work, num_channels=channels, adc="adc.txt", banks={}, lines=[],
                  stuck=f"echo lane {lane} bit {bit} held at {value}")
    return [f"echo lane {lane} bit {bit} held at {value}: signature {expected:08x}, "
            f"good chip {signature(channels):08x}"]


def dynamic_lines(work, expect):
    """Scripted lines of a run whose fires were timed by cycle, in fire order."""
    fires, origin = t.read_fires(work)
    plan = expect["dynamic"]
    absent = plan.get("absent", [])
    lines = []
    count = 0
    for period, line in fires:
        if line in absent:
            lines.append(dict(period=period - origin, line=line, outcome="absent"))
            continue
        lines.append(dict(period=period - origin, line=line, generation=plan["generation"],
                          dropped_before=plan["dropped_before"][min(count, plan["lines"] - 1)]))
        count += 1
    errors = [] if count == plan["lines"] else [f"{count} lines fired, expected {plan['lines']}"]
    return lines, errors


def fire_timing(work, expect):
    """Cycle of each request fire after the last access cycle of its CTRL.SELFTEST write,
    which is the start cycle of the next command."""
    commands = [text.strip() for text in (work / "script.txt").read_text().splitlines()
                if text.strip() and not text.lstrip().startswith("#")]
    cycles = t.command_cycles(work)
    fired = {}
    for text in (work / "tb.log").read_text().splitlines():
        head, _, rest = text.partition(": ")
        if rest.startswith("fire line "):
            fired.setdefault(int(rest.split()[2]), []).append(int(head.split()[0]))
    request = f"apb_write {t.CTRL:05x} {CTRL_SELFTEST:08x}"
    writes = [i for i, text in enumerate(commands) if text == request]
    errors = []
    for (line, delay), index in zip(expect["request_fires"], writes):
        if index + 1 >= len(cycles):
            errors.append(f"the run ended before the request for the fire of line {line}")
            break
        seen = [cycle - cycles[index + 1] for cycle in fired.get(line, [])]
        if seen != [delay]:
            errors.append(f"line {line} fired {seen} cycles after the last access cycle of "
                          f"the request write, expected {delay}")
    return errors


# DELIBERATE TEST BUGS
def read_bugs():
    with open(BUGS) as source:
        rows = [r for r in csv.reader(source, delimiter="\t") if r and not r[0].startswith("#")]
    if rows[0] != BUG_FIELDS:
        sys.exit(f"{BUGS.name}: header {rows[0]}, expected {BUG_FIELDS}")
    return {row[0]: dict(zip(BUG_FIELDS, row)) for row in rows[1:]}


def draw(count):
    """Add the next count front-end bugs. The candidate lines (the first mutant operator of
    each drawable line) are shuffled by shuf from a source made of the recorded seed, and
    lines already in the table are passed over."""
    sys.path.insert(0, str(t.ROOT / "dv" / "mutants"))
    import mutants

    # Rows proved equivalent have left the table but keep their ids and lines.
    bugs = read_bugs()
    proved = [row.split("\t") for row in PROVED.read_text().splitlines()
              if row and not row.startswith("#") and not row.startswith("id\t")]
    taken = {(b["file"], b["old"].strip()) for b in bugs.values()}
    taken |= {(row[1], row[3].strip()) for row in proved}
    pool = [c for path in FRONT_END for c in mutants.candidates(path)]
    source = t.ROOT / "build" / "selftest_bugs" / f"seed_{DRAW_SEED}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(DRAW_SEED) * 4096).encode())
    order = subprocess.run(["shuf", f"--random-source={source}"], text=True, check=True,
                           input="\n".join(str(i) for i in range(len(pool))),
                           capture_output=True).stdout.split()
    revision = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=t.ROOT, text=True,
                              capture_output=True, check=True).stdout.strip()
    lines = BUGS.read_text().rstrip("\n").split("\n")
    number = max([int(b[1:]) for b in bugs if b.startswith("f")] +
                 [int(row[0][1:]) for row in proved if row[0].startswith("f")] + [0])
    for rank, index in enumerate(order):
        path, line, kind, old, new = pool[int(index)]
        if count == 0:
            break
        if (path, old.strip()) in taken:
            continue
        number += 1
        count -= 1
        lines.append("\t".join([f"f{number}", path, str(line), old.strip(), new.strip(),
                                f"front end, {kind} line, rank {rank} of the {len(pool)} "
                                f"candidate lines of revision {revision}, seed {DRAW_SEED}"]))
    BUGS.write_text("\n".join(lines) + "\n")


def find_line(text, bug):
    """The planted line: the row's line while it holds the old text, otherwise the one line
    of the file that does, so that the row follows edits elsewhere in the file."""
    index = int(bug["line"]) - 1
    if index < len(text) and text[index].strip() == bug["old"].strip():
        return index
    found = [i for i, line in enumerate(text) if line.strip() == bug["old"].strip()]
    if len(found) != 1:
        sys.exit(f"bug {bug['id']}: the old text occurs {len(found)} times in {bug['file']}")
    return found[0]


def planted(work, channels, bug_id):
    """A copy of the RTL with one planted line, whose self-test must report fail."""
    bug = read_bugs()[bug_id]
    copy = work / "rtl"
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(t.ROOT / "rtl", copy)
    target = copy / Path(bug["file"]).relative_to("rtl")
    text = target.read_text().split("\n")
    index = find_line(text, bug)
    indent = re.match(r"\s*", text[index]).group(0)
    text[index] = indent + bug["new"].strip()
    target.write_text("\n".join(text))

    # File lists that name the copy in place of rtl/
    relative = copy.relative_to(t.ROOT).as_posix()
    file_list = re.sub(r"\brtl(?=/|$)", relative, (t.ROOT / "rtl" / "lbf.f").read_text(), flags=re.M)
    (work / "lbf.f").write_text(file_list)
    tb_list = (t.ROOT / "dv" / "tb" / "tb.f").read_text()
    if "-f rtl/lbf.f" not in tb_list:
        sys.exit("dv/tb/tb.f does not include rtl/lbf.f")
    (work / "tb.f").write_text(tb_list.replace("-f rtl/lbf.f", f"-f {work.relative_to(t.ROOT).as_posix()}/lbf.f"))

    s = t.Script()
    s("sink 100 1")
    s.poll(SELFTEST_STATUS, DONE, DONE)
    s.reg_read(SELFTEST_STATUS, DONE | FAIL, RESULT)
    s.reg_read(t.IRQ_RAW, IRQ_SELFTEST_DONE, IRQ_SELFTEST_DONE)
    s.write(work / "script.txt")
    idle_expect(work, channels)
    return [f"bug {bug_id} in {bug['file']}: {bug['old'].strip()} -> {bug['new'].strip()}"]


CASES = {
    "top_selftest_post": (power_on, 16),
    "top_selftest_post_128": (power_on, 128),
    "top_selftest_post_8": (power_on, 8),
    "top_selftest_post_24": (power_on, 24),
    "top_selftest_post_40": (power_on, 40),
    "top_selftest_request": (request, 16),
    "top_selftest_reset": (reset, 16),
    "top_selftest_commit_freeze": (commit_freeze, 16),
    "top_selftest_timeout": (timeout, 16),
    "top_selftest_request_fire": (request_fire, 16),
    "top_selftest_echo_stuck": (lambda work, n: echo_stuck(work, n, 9, 5, 1), 16),
    "top_selftest_echo_stuck_128": (lambda work, n: echo_stuck(work, n, 37, 4, 0), 128),
}


def prepare(work):
    if work.name.startswith("top_selftest_bug_"):
        report = planted(work, 16, work.name.removeprefix("top_selftest_bug_"))
    else:
        case, channels = CASES[work.name]
        report = case(work, channels)
    (work / "report.txt").write_text("\n".join(report) + "\n")


def check(work):
    print((work / "report.txt").read_text(), end="")
    expect = t.load_expect(work)
    errors = []
    lines = None
    if "dynamic" in expect:
        lines, errors = dynamic_lines(work, expect)
    if "request_fires" in expect:
        errors += fire_timing(work, expect)
    if "stuck" in expect and expect["stuck"] not in (work / "log.txt").read_text():
        errors.append(f"the run's plusargs do not give '{expect['stuck']}'")
    checker = t.Checker(work, lines=lines)
    checker.errors += errors
    checker.check_lines()
    return checker.finish()


if __name__ == "__main__":
    if sys.argv[1:2] == ["draw"]:
        raise SystemExit(draw(int(sys.argv[2])))
    raise SystemExit(t.main(prepare, check))
