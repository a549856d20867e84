import sys

import numpy as np
from scipy import signal

import toplib as t

CHANNELS = 16
PRI = 1400
SAMPLES = 1024
FIRES = [(100, 0), (1500, 1), (2900, 2)]
ECHO_DEPTH = 300.0  # samples along beam 1
ECHO_FREQUENCY = 5e6 / 32e6
MIN_DYNAMIC_RANGE = 50.0  # dB, error power below the peak


def echo_taps():
    n = np.arange(128)
    taps = np.hanning(128) * np.cos(2 * np.pi * ECHO_FREQUENCY * (n - 63.5))
    return taps * 1.5 / np.abs(np.fft.fft(taps, 256)).max()


def unit_spectrum():
    bank = t.scan_bank(CHANNELS, num_lines=4, num_samples=SAMPLES, decimation=1)
    codes = t.random_adc(FIRES[-1][0] + 2500, CHANNELS, seed=21, spread=1900)
    return bank, codes, dict(kind="unit")


def point_echo():
    bank = t.scan_bank(CHANNELS, num_lines=4, num_samples=SAMPLES, decimation=1,
                       discard=64, taps=echo_taps(), nco_step=10240)
    codes = np.full((FIRES[-1][0] + 2500, CHANNELS), t.phantom.IDLE_CODE)
    array = t.geometry.Array("linear", *[np.array(v) for v in t.frontend.decode_elements(
        bank.elements)])
    entry = t.frontend.decode_entry(bank.scan[1])
    origin = (entry.origin_x[1] / 16, entry.origin_z[1] / 16)
    scale = 1 << t.geometry.DIR_FRAC
    direction = (entry.sin_theta[1] / scale, entry.cos_theta[1] / scale)
    target = t.phantom.Target(origin[0] + ECHO_DEPTH * direction[0],
                              origin[1] + ECHO_DEPTH * direction[1], 0.6)
    transmit = t.phantom.Transmit(origin[0], origin[1], direction[0], direction[1],
                                  entry.t0 / 16)
    for period, line in FIRES:
        lane = t.phantom.echoes(array, [target], transmit, PRI, fire_period=0,
                                noise=0.002, seed=period, frequency=ECHO_FREQUENCY)
        codes[period:period + PRI] = t.phantom.adc_codes(lane)
    return bank, codes, dict(kind="echo", taps=list(echo_taps()))


def prepare(work):
    make = point_echo if "echo" in work.name else unit_spectrum
    bank, codes, extra = make()
    bank.output_shift = t.fit_output_shift(bank, codes, FIRES[:2])
    if "saturation" in work.name:
        # Three bits too little shift, so the I/Q clip and the trailers flag it
        bank.output_shift = max(0, bank.output_shift - 3)
        extra["kind"] = "saturation"
    bank.write(work / "bank_a.txt")
    t.phantom.write_adc(work / "adc.txt", codes)

    s = t.Script()
    s("load_bank bank_a.txt")
    s.commit(bank.crc(), 1)
    s("sink 60 6")
    s("adc adc.txt")
    for period, line in FIRES:
        s.fire(period, line)
    s(f"wait_packets {len(FIRES)}")
    s.write(work / "script.txt")
    t.save_expect(work, num_channels=CHANNELS, adc="adc.txt", banks={"1": "bank_a.txt"},
                  lines=[dict(period=p, line=l, generation=1) for p, l in FIRES], **extra)


def check(work):
    checker = t.Checker(work)
    checker.check_lines()
    expect = checker.expect
    bank = checker.banks[1]
    figures = []
    for period, line in FIRES:
        found = checker.packet_of(period)
        if len(found) != 1:
            continue
        seen = found[0].iq
        model = checker.model(1, line, period)
        entry = bank.entry(line)
        stages = entry["decimation"]
        if expect["kind"] == "saturation":
            if not found[0].status & t.packets.STATUS_SATURATION:
                checker.error(f"line {line}: saturation bit clear in the trailer")
            continue
        if expect["kind"] == "unit":
            # The pulse compression returns its input within the FFT round-trip bound.
            reference, _ = t.backend.ddc(model.sums, entry["decimation"], bank.gain,
                                         bank.nco_step, bank.output_shift)
            peak = np.abs(model.sums).max()
            spread = np.abs(t.backend.halfband_taps()).sum()
            bound = ((256 + peak / 4096) * spread ** stages) / 2 ** bank.output_shift + 2
        else:
            taps = np.array(expect["taps"])
            discard = entry["discard"]
            rf = np.stack([signal.oaconvolve(model.sums[:, b], taps)[discard:discard + SAMPLES]
                           for b in range(4)], axis=1)
            reference, _ = t.backend.ddc(np.round(rf).astype(np.int64), entry["decimation"],
                                         bank.gain, bank.nco_step, bank.output_shift)
            bound = None
        if len(seen) != len(reference):
            continue
        error = seen - reference
        worst = max(np.abs(error.real).max(), np.abs(error.imag).max())
        power = np.mean(np.abs(error) ** 2)
        peak_power = np.abs(reference).max() ** 2
        range_db = 10 * np.log10(peak_power / max(power, 1e-12))
        figures.append(f"line {line}: largest I/Q error {worst:.0f} LSB, error power "
                       f"{range_db:.1f} dB below the peak")
        if bound is not None and worst > bound:
            checker.error(f"line {line}: unit spectrum error {worst} above the bound {bound:.1f}")
        if bound is None and range_db < MIN_DYNAMIC_RANGE:
            checker.error(f"line {line}: error power only {range_db:.1f} dB below the peak")
    return checker.finish(figures)


if __name__ == "__main__":
    raise SystemExit(t.main(prepare, check))
