import zlib
from dataclasses import dataclass, field

import numpy as np

# BANK LAYOUT, word offsets
SHADOW_BASE = 0x10000
SCAN_OFS = 0x0000
ELEM_OFS = 0x1000
APOD_OFS = 0x1080
GAIN_OFS = 0x10C0
BREG_OFS = 0x1100
SPEC_OFS = 0x1400

SCAN_ENTRIES = 256
SCAN_WORDS = 16
APOD_TABLE_LEN = 64
GAIN_TABLE_LEN = 64
BREG_WORDS = 16
MAX_PARTITIONS = 4
FFT_LEN = 256

# BANK REGISTER WORDS
BREG_NUM_LINES = 0
BREG_START_DEPTH = 1
BREG_APERTURE_SLOPE = 2
BREG_NCO_STEP = 3
BREG_OUTPUT_SHIFT = 4

UNITY_WEIGHT = 0x8000  # apodization 1.0
UNITY_GAIN = 0x1000  # u4.12


def pack_complex(re, im):
    return ((int(im) & 0xFFFF) << 16) | (int(re) & 0xFFFF)


@dataclass
class Bank:
    """One configuration bank image, every word of it, in bank word offsets."""
    num_channels: int
    scan: list = field(default_factory=list)  # 16-word lists, entry e is line e
    elements: list = field(default_factory=list)  # packed x/z words
    apodization: list = field(default_factory=lambda: [UNITY_WEIGHT] * APOD_TABLE_LEN)
    gain: list = field(default_factory=lambda: [UNITY_GAIN] * GAIN_TABLE_LEN)
    start_depth: int = 32  # u11.1
    aperture_slope: int = 1 << 12  # u2.14, F# 2
    nco_step: int = 0
    output_shift: int = 0
    spectra: np.ndarray = None  # complex codes [partition, bin], re and im 16-bit ints
    reserved_registers: list = field(default_factory=lambda: [0] * 11)
    num_lines: int = None  # NUM_LINES register, the scan length unless set

    def __post_init__(self):
        if self.spectra is None:
            self.spectra = np.zeros((MAX_PARTITIONS, FFT_LEN), dtype=np.complex128)
        if not self.elements:
            self.elements = [0] * self.num_channels

    # CONTENT
    def registers(self):
        words = [len(self.scan) if self.num_lines is None else self.num_lines, self.start_depth, self.aperture_slope, self.nco_step,
                 self.output_shift] + list(self.reserved_registers)
        return words[:BREG_WORDS]

    def sections(self):
        """The bank as (offset, words) in CRC order."""
        scan = []
        for e in range(SCAN_ENTRIES):
            entry = list(self.scan[e]) if e < len(self.scan) else []
            scan += (entry + [0] * SCAN_WORDS)[:SCAN_WORDS]
        spectra = [pack_complex(self.spectra[p, k].real, self.spectra[p, k].imag)
                   for p in range(MAX_PARTITIONS) for k in range(FFT_LEN)]
        return [(SCAN_OFS, scan),
                (ELEM_OFS, list(self.elements)[:self.num_channels]),
                (APOD_OFS, [int(w) & 0xFFFF for w in self.apodization]),
                (GAIN_OFS, [int(w) & 0xFFFF for w in self.gain]),
                (BREG_OFS, self.registers()),
                (SPEC_OFS, spectra)]

    def words(self):
        image = {}
        for offset, words in self.sections():
            for i, word in enumerate(words):
                image[offset + i] = int(word) & 0xFFFFFFFF
        return image

    def crc(self):
        data = bytearray()
        for _, words in self.sections():
            for word in words:
                data += (int(word) & 0xFFFFFFFF).to_bytes(4, "little")
        return zlib.crc32(bytes(data)) & 0xFFFFFFFF

    def write(self, path):
        with open(path, "w") as out:
            for offset, word in sorted(self.words().items()):
                out.write(f"{offset:04x} {word:08x}\n")

    # DECODED FIELDS
    def entry(self, line):
        return decode_entry(self.scan[line])


def decode_entry(words):
    word0, word1 = words[0], words[1]
    t0 = word1 & 0xFFFF
    return dict(num_samples=word0 & 0x3FFF,
                decimation=(word0 >> 14) & 3,
                partitions=((word0 >> 16) & 3) + 1,
                discard=(word0 >> 18) & 0x1FF,
                t0=t0 - (1 << 16) if t0 & 0x8000 else t0,
                latency=(word1 >> 16) & 0x3FF)


def entry_words(num_samples, decimation=1, partitions=1, discard=0, t0=0, latency=464,
                beams=None):
    """Scan entry words from fields, with beams as (origin word, sin code, cos code)."""
    beams = beams or [(0, 0, 1 << 30)] * 4
    words = [num_samples | (decimation << 14) | ((partitions - 1) << 16) | (discard << 18),
             (t0 & 0xFFFF) | (latency << 16)]
    for origin, sin_code, cos_code in beams:
        words += [origin & 0xFFFFFFFF, sin_code & 0xFFFFFFFF, cos_code & 0xFFFFFFFF]
    return words + [0, 0]


def from_scan(scan, num_channels, **settings):
    """Bank from a geometry Scan (array, entries, start depth, aperture slope)."""
    bank = Bank(num_channels,
                scan=[entry.words() for entry in scan.entries],
                elements=scan.array.element_words()[:num_channels],
                start_depth=scan.start_depth,
                aperture_slope=scan.aperture_slope)
    for name, value in settings.items():
        setattr(bank, name, value)
    return bank


def signed16(value):
    return value - (1 << 16) if value & 0x8000 else value


def load(path, num_channels):
    """Bank from an image file of OFFSET VALUE lines, the inverse of Bank.write."""
    image = {}
    with open(path) as source:
        for line in source:
            fields = line.split()
            if len(fields) == 2:
                image[int(fields[0], 16)] = int(fields[1], 16)
    word = lambda offset: image.get(offset, 0)
    registers = [word(BREG_OFS + i) for i in range(BREG_WORDS)]
    num_lines = registers[BREG_NUM_LINES]
    used = [e for e in range(SCAN_ENTRIES)
            if any(word(SCAN_OFS + SCAN_WORDS * e + i) for i in range(SCAN_WORDS))]
    num_entries = max([num_lines & 0x1FF] + [e + 1 for e in used])
    spectra = np.zeros((MAX_PARTITIONS, FFT_LEN), dtype=np.complex128)
    for p in range(MAX_PARTITIONS):
        for k in range(FFT_LEN):
            value = word(SPEC_OFS + FFT_LEN * p + k)
            spectra[p, k] = complex(signed16(value & 0xFFFF), signed16(value >> 16))
    bank = Bank(num_channels,
                scan=[[word(SCAN_OFS + SCAN_WORDS * e + i) for i in range(SCAN_WORDS)]
                      for e in range(num_entries)],
                elements=[word(ELEM_OFS + c) for c in range(num_channels)],
                apodization=[word(APOD_OFS + i) & 0xFFFF for i in range(APOD_TABLE_LEN)],
                gain=[word(GAIN_OFS + i) & 0xFFFF for i in range(GAIN_TABLE_LEN)],
                start_depth=registers[BREG_START_DEPTH] & 0xFFF,
                aperture_slope=registers[BREG_APERTURE_SLOPE] & 0xFFFF,
                nco_step=registers[BREG_NCO_STEP] & 0xFFFF,
                output_shift=registers[BREG_OUTPUT_SHIFT] & 0xF,
                spectra=spectra,
                reserved_registers=registers[5:],
                num_lines=num_lines)
    bank.scan_image = [word(SCAN_OFS + i) for i in range(SCAN_ENTRIES * SCAN_WORDS)]
    return bank


# STATE AFTER RESET
def after_reset(num_channels):
    """Words that reset defines in either bank, all zero. These are the tables in flops.
    The scan table and the spectra are in RAM and stay undefined until written."""
    tables = [(ELEM_OFS, num_channels), (APOD_OFS, APOD_TABLE_LEN), (GAIN_OFS, GAIN_TABLE_LEN),
              (BREG_OFS, BREG_WORDS)]
    return {offset + i: 0 for offset, length in tables for i in range(length)}


def difference(new, old):
    """Words of new that differ from old, as a dict, for loading over a known shadow."""
    old_words = old.words()
    return {offset: value for offset, value in new.words().items()
            if old_words.get(offset) != value}


def write_words(path, words):
    with open(path, "w") as out:
        for offset, word in sorted(words.items()):
            out.write(f"{offset:04x} {word:08x}\n")
