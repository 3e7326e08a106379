#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

# The one line of the top-level testbench that this script changes. Its checks
# and every other line are copied as they are.
RANDOM_CALL = '"random_mixed": test_random(300);'
DEFAULT_STEPS = 300


def main():
    parser = argparse.ArgumentParser(
        description="Gate-level copy of the top-level testbench whose random_mixed test "
        "takes its number of steps from +RANDOM_STEPS=N (300 when not given)."
    )
    parser.add_argument("tb", type=Path, help="dv/tb/hnt_tb.sv")
    parser.add_argument("out", type=Path, help="copy to write")
    args = parser.parse_args()

    text = args.tb.read_text()
    count = text.count(RANDOM_CALL)
    if count != 1:
        raise SystemExit(f"make_random_tb: {args.tb} holds {count} copies of '{RANDOM_CALL}', expected 1")

    replacement = (
        '"random_mixed": begin\n'
        "        int unsigned steps;\n"
        f"        steps = {DEFAULT_STEPS};\n"
        '        void\'($value$plusargs("RANDOM_STEPS=%d", steps));\n'
        '        $display("gate-level random test: %0d steps", steps);\n'
        "        test_random(steps);\n"
        "      end"
    )
    header = "// Copy of the top-level testbench written by syn/gate/make_random_tb.py.\n"
    args.out.write_text(header + text.replace(RANDOM_CALL, replacement))
    return 0


if __name__ == "__main__":
    sys.exit(main())
