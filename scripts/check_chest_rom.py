#!/usr/bin/env python3
"""Check that the committed snp_chest tables equal a fresh run of their generator"""
import pathlib
import re
import sys
import tempfile

import gen_chest_rom


def squeeze(path):
    # Drop white space, because the committed tables went through verible-verilog-format
    return re.sub(r"\s+", "", path.read_text())


def main():
    committed = (gen_chest_rom.OUT, gen_chest_rom.MODEL)
    with tempfile.TemporaryDirectory() as scratch:
        scratch = pathlib.Path(scratch)

        # Write every table into a scratch folder instead of the tree
        gen_chest_rom.OUT = scratch / "rtl"
        gen_chest_rom.MODEL = scratch / "model"
        gen_chest_rom.MODEL.mkdir()
        gen_chest_rom.main()

        # Compare each generated file with its committed copy
        differ = 0
        for folder, tree in zip((gen_chest_rom.OUT, gen_chest_rom.MODEL), committed):
            for fresh in sorted(folder.iterdir()):
                kept = tree / fresh.name
                same = kept.is_file() and squeeze(fresh) == squeeze(kept)
                print(f"check_chest_rom: {kept.relative_to(gen_chest_rom.ROOT)} "
                      f"{'matches' if same else 'DIFFERS'}", flush=True)
                differ += not same
    print("FAIL" if differ else "PASS")
    return 1 if differ else 0


if __name__ == "__main__":
    sys.exit(main())
