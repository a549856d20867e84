from dataclasses import dataclass

import numpy as np

from . import backend, frontend


@dataclass
class LineExpect:
    iq: np.ndarray  # [m, beam] complex, I + j Q
    sums: np.ndarray  # [n, beam] beam sums into the framer
    rf: np.ndarray  # [n, beam] compressed beams after the discard
    masked: int
    trk_fault: bool
    saturation: bool
    cascade_status: int = 0  # trailer bits 2, 4 and 5

    @property
    def status(self):
        return ((1 << 1) * self.trk_fault | (1 << 3) * self.saturation | self.cascade_status,
                self.masked)


def back_end(bank, entry, sums):
    """Compressed beams, I/Q and the saturation flag of one line from its beam sums."""
    rf = backend.compress(sums, entry["num_samples"], entry["discard"], entry["partitions"],
                          bank.spectra)
    iq, saturation = backend.ddc(rf, entry["decimation"], bank.gain, bank.nco_step,
                                 bank.output_shift)
    return rf, iq, saturation


def run_line(bank, line, samples, fire_row, fire_period=1 << 20, dead_mask=0):
    """Whole line: front end from ingest samples [period, channel], then the back end."""
    front = frontend.run_line(bank, line, samples, fire_row, fire_period, dead_mask)
    entry = bank.entry(line)
    rf, iq, saturation = back_end(bank, entry, front.sums)
    return LineExpect(iq, front.sums, rf, front.masked, front.trk_fault, saturation)
