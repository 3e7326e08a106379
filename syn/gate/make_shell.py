#!/usr/bin/env python3
import argparse
import re
import sys
from pathlib import Path

NETLIST_TOP = "hnt_top_gates"


def rtl_header(path):
    text = path.read_text()
    match = re.search(r"^module hnt_top\b.*?^\);\n", text, re.MULTILINE | re.DOTALL)
    if not match:
        raise SystemExit(f"make_shell: no port list of hnt_top in {path}")
    return match.group(0)


def main():
    parser = argparse.ArgumentParser(
        description="Gate-level shell of hnt_top: the RTL's parameters and ports around the netlist."
    )
    parser.add_argument("rtl", type=Path, help="rtl/hnt_top.sv")
    parser.add_argument("netlist", type=Path, help="synthesized netlist of hnt_top")
    parser.add_argument("out_netlist", type=Path, help="netlist with its top renamed")
    parser.add_argument("out_shell", type=Path, help="shell module")
    parser.add_argument("--timeout-shift", type=int, default=0,
                        help="TimeoutShift that the netlist was built with")
    args = parser.parse_args()

    netlist = args.netlist.read_text()
    renamed, count = re.subn(r"^module hnt_top\(", f"module {NETLIST_TOP}(", netlist,
                             flags=re.MULTILINE)
    if count != 1:
        raise SystemExit(f"make_shell: {args.netlist} holds {count} modules named hnt_top")
    args.out_netlist.write_text(renamed)

    # The netlist keeps one TimeoutShift. The shell takes the testbench's value
    # and says so when it differs, because completion timeouts then run longer.
    shell = (
        "// Gate-level shell of hnt_top, written by syn/gate/make_shell.py.\n"
        + rtl_header(args.rtl)
        + "\n"
        + f"  {NETLIST_TOP} u_gates (.*);\n\n"
        + "  initial begin\n"
        + f"    if (TimeoutShift != {args.timeout_shift}) begin\n"
        + f'      $display("NOTE netlist built with TimeoutShift {args.timeout_shift}, '
        + 'testbench asks %0d", TimeoutShift);\n'
        + "    end\n"
        + "  end\n\n"
        + "endmodule\n"
    )
    args.out_shell.write_text(shell)
    return 0


if __name__ == "__main__":
    sys.exit(main())
