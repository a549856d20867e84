#!/usr/bin/env python3
import random
import struct
import sys
import zlib
from pathlib import Path

IMAGE_WORDS = 0x1800


def mapped(word, channels):
    return (word < 0x1000 or 0x1000 <= word < 0x1000 + channels or 0x1080 <= word < 0x1110
            or 0x1400 <= word < 0x1800)


def main():
    out = Path(sys.argv[1])
    channels = int(sys.argv[2])
    seed = int(sys.argv[3]) if len(sys.argv) > 3 else 1
    rng = random.Random(seed)
    out.mkdir(parents=True, exist_ok=True)

    image = [0] * IMAGE_WORDS
    for word in range(IMAGE_WORDS):
        if not mapped(word, channels):
            continue
        value = rng.getrandbits(32)
        if 0x1080 <= word < 0x1100:
            value &= 0xFFFF
        if word == 0x1101:
            value = (value & ~0xFFF) | rng.randint(32, 0xFFF)
        image[word] = value

    stream = b"".join(struct.pack("<I", image[w]) for w in range(IMAGE_WORDS)
                      if mapped(w, channels))
    crc = zlib.crc32(stream) & 0xFFFFFFFF

    (out / "image.hex").write_text("".join(f"{v:08x}\n" for v in image))
    (out / "image_crc.hex").write_text(f"{crc:08x}\n")


if __name__ == "__main__":
    main()
