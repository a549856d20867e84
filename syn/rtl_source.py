#!/usr/bin/env python3
"""Print the RTL a synthesis run reads: git revision, local changes and a hash of the files.

usage: rtl_source.py <file list>

The hash covers the file list, every file it names and the include files of its include
directories, in that order.
"""

import hashlib
import subprocess
import sys
from pathlib import Path


def source_files(file_list):
    files = [file_list]
    include_dirs = []
    for line in file_list.read_text().splitlines():
        entry = line.strip()
        if not entry or entry.startswith("//") or entry.startswith("#"):
            continue
        if entry.startswith("+incdir+"):
            include_dirs.append(Path(entry[len("+incdir+"):]))
        elif entry.startswith("+") or entry.startswith("-"):
            continue
        else:
            files.append(Path(entry))
    for directory in include_dirs:
        files.extend(sorted(directory.glob("*.svh")))
    return files


def rtl_hash(file_list):
    digest = hashlib.sha256()
    for path in source_files(Path(file_list)):
        if not path.is_file():
            raise FileNotFoundError(f"{path} is named by {file_list} but missing")
        digest.update(str(path).encode() + b"\0")
        digest.update(path.read_bytes())
    return digest.hexdigest()[:16]


def git(*args):
    result = subprocess.run(["git", *args], capture_output=True, text=True, check=True)
    return result.stdout.strip()


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: rtl_source.py <file list>")
    file_list = sys.argv[1]
    revision = git("rev-parse", "--short=12", "HEAD")
    changed = git("status", "--porcelain", "--", "rtl")
    print(f"revision {revision}")
    print(f"rtl_local_changes {'yes' if changed else 'no'}")
    print(f"rtl_hash {rtl_hash(file_list)}")


if __name__ == "__main__":
    main()
