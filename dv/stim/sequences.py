# PSS, SSS and PBCH DMRS vectors for the model self-test

import argparse
import os
import sys

import numpy as np

from . import nr

# Cells of the PBCH DMRS vectors: edges of N_ID1 and every N_ID2 and cell_id mod 4
DMRS_CELLS = (0, 1, 2, 3, 4, 17, 301, 502, 737, 1006, 1007)


def lines():
    for nid2 in range(3):
        values = nr.pss(nid2).astype(int)
        yield "P " + str(nid2) + " " + " ".join(str(v) for v in values)
    for cell_id in range(1008):
        values = nr.sss(cell_id).astype(int)
        yield "S " + str(cell_id) + " " + " ".join(str(v) for v in values)
    for cell_id in DMRS_CELLS:
        for ibar in range(8):
            values = nr.pbch_dmrs(cell_id, ibar)
            bits = np.empty(2 * values.size, dtype=int)
            bits[0::2] = values.real < 0
            bits[1::2] = values.imag < 0
            yield f"D {cell_id} {ibar} " + "".join(str(b) for b in bits)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m dv.stim.sequences",
                                     description="Write py3gpp PSS, SSS and PBCH DMRS vectors.")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)
    folder = os.path.dirname(args.out)
    if folder:
        os.makedirs(folder, exist_ok=True)
    count = 0
    with open(args.out, "w") as handle:
        for line in lines():
            handle.write(line + "\n")
            count += 1
    print(f"sequences: {count} vectors in {args.out}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
