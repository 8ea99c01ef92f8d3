#!/usr/bin/env python3
# =============================================================================
# test_check_reports.py
# Edited layout summaries against the report check
# =============================================================================

import os
import re
import subprocess
import sys
import tempfile

CHECK = os.path.join(os.path.dirname(os.path.abspath(__file__)), "check_reports.py")

# Routed nyl_out, with its path lists cut to three lines
SUMMARY = """\
== design
name       nyl_out
variant    lanes32_ed1_soft1
stage      route
period_ps  2604.0
runtime_s  244
== cells
cells           3223
cell_area_um2   425.8
macro_area_um2  0.0
area_um2        425.8
macro_types     0
== macros
== ports
inputs          999
input_no_min    0
input_no_max    0
outputs         97
output_no_min   0
output_no_max   0
== route
unrouted_nets   0
drc_violations  0
== clock
WC  estimate  120.00
WC  min       126.46
WC  max       146.10
WC  midpoint  136.28
WC  used      136.28
BC  estimate  120.00
BC  min       63.48
BC  max       74.28
BC  midpoint  68.88
BC  used      68.88
== slack
WC  setup  60.8
WC  hold   44.3
BC  setup  299.1
BC  hold   26.8
== paths WC setup
60.8 rst_n m_axis_tuser
70.2 rst_n m_axis_tlast
73.3 rst_n m_axis_tvalid
== paths BC hold
26.8 read_first_s1$_DFF_PN0_/QN beat_first_s2$_DFF_PN0_/D
28.6 core_out_tok[16] out_jobq_cpl[16]$_DFFE_PN0P_/D
30.5 read_last_s1$_DFF_PN0_/QN beat_last_s2$_DFF_PN0_/D
== reset
outputs    43
stray      0
WC  setup  60.8 m_axis_tuser
WC  hold   333.0 m_axis_tid[2]
BC  setup  299.1 m_axis_tuser
BC  hold   156.2 m_axis_tid[2]
"""

# Output ports of nyl_out with their widths, the first five of them the block's
BLOCK_PORTS = {"m_axis_tdata": 32, "m_axis_tid": 8, "m_axis_tlast": 1, "m_axis_tuser": 1,
               "m_axis_tvalid": 1}
UNIT_PORTS = {"out_jobq_cpl": 35, "out_banks_rd_addr": 8, "out_jobq_cpl_late_abort": 1}

NO_RESET = [(r"^outputs    43\nstray      0\n(?:.*\n)*", "none\n")]

# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------

# Label, edits of the summary, output ports, and the failure the check must
# print, or None where it must pass
CASES = [
    ("routed unit", [], "block", None),
    ("unit without block outputs", NO_RESET, "unit", None),

    ("WC timed against the estimate", [(r"^WC  used .*$", "WC  used      120.00")], "block",
     "WC ports timed against 120.0 ps, not the measured midpoint"),
    ("midpoint off the tree", [(r"^WC  midpoint .*$", "WC  midpoint  140.00"),
                               (r"^WC  used .*$", "WC  used      140.00")], "block",
     "WC midpoint 140.0 ps is not halfway"),
    ("clock figure missing", [(r"^BC  max .*\n", "")], "block", "BC lacks max"),
    ("clock figure unparsable", [(r"^WC  min .*$", "WC  min       126.46ps")], "block",
     "cannot parse"),
    ("tree minimum above maximum", [(r"^WC  min .*$", "WC  min       150.00")], "block",
     "WC minimum latency 150.0 ps above the maximum"),
    ("clock section missing", [(r"^== clock\n(?:.*\n)*?(?===)", "")], "block",
     "missing section 'clock'"),

    ("negative reset slack", [(r"^WC  setup  60.8 m_axis_tuser$", "WC  setup  -3.6 m_axis_tuser")],
     "block", "reset: WC setup: negative slack -3.6 ps"),
    ("reset slack rounded to zero", [(r"^BC  hold   156.2 ", "BC  hold   -0.0 ")], "block",
     "reset: BC hold: negative slack -0.0 ps"),
    ("reset without path", [(r"^WC  setup  60.8 m_axis_tuser$", "WC  setup  no_path")], "block",
     "reset: WC setup: no timed path"),
    ("reset line missing", [(r"^BC  hold   156.2 .*\n", "")], "block", "reset: no BC hold line"),
    ("reset section missing", [(r"^== reset\n(?:.*\n)*", "")], "block", "missing section 'reset'"),
    ("none in a unit with block outputs", NO_RESET, "block",
     "reset: 'none', but the design holds 43 outputs of the block"),
    ("block outputs miscounted", [(r"^outputs    43$", "outputs    42")], "block",
     "reset: 42 outputs of the block timed, but the design holds 43"),
    ("stray output reached", [(r"^stray      0$", "stray      1")], "block",
     "rst_n reaches 1 outputs that are not the block's"),
    ("no block output but timed", [(r"^outputs    43$", "outputs    0")], "block",
     "no block output in the design, but the section is not 'none'"),

    ("input without minimum delay", [(r"^input_no_min    0$", "input_no_min    1")], "block",
     "1 input ports without a min delay"),
    ("output without maximum delay", [(r"^output_no_max   0$", "output_no_max   2")], "block",
     "2 output ports without a max delay"),
    ("router DRC violations", [(r"^drc_violations  0$", "drc_violations  4")], "block",
     "drc_violations: 4"),
    ("unrouted net", [(r"^unrouted_nets   0$", "unrouted_nets   1")], "block", "unrouted_nets: 1"),
    ("setup slack rounded to zero", [(r"^WC  setup  60.8$", "WC  setup  -0.0")], "block",
     "WC setup: negative slack -0.0 ps"),
    ("path slack rounded to zero", [(r"^26.8 read_first", "-0.0 read_first")], "block",
     "BC hold: negative slack -0.0 ps from read_first_s1"),
    ("port constraints missing", [], None, "nyl_route_ports.sdc"),
]

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------


def write_reports(folder, kind):
    """Timing reports of the summary, and the constraints with the given outputs."""
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            with open(os.path.join(folder, f"nyl_route_{corner}_{check}.rpt"), "w",
                      encoding="utf-8") as handle:
                handle.write("                            26.8   slack (MET)\n")
    open(os.path.join(folder, "nyl_route_ports.rpt"), "w", encoding="utf-8").close()
    if kind is None:
        return

    ports = dict(UNIT_PORTS)
    if kind == "block":
        ports.update(BLOCK_PORTS)
    lines = ["create_clock -name clk_io -period 2604.0000 ",
             "set_clock_latency -source 120.0000 [get_clocks {clk_io}]",
             "set_input_delay 20.0000 -clock [get_clocks {clk_io}] -min -add_delay "
             "[get_ports {rst_n}]"]
    for name, width in ports.items():
        bits = [name] if width == 1 else [f"{name}[{bit}]" for bit in range(width)]
        for bit in bits:
            for min_max, value in (("min", "-40.0000"), ("max", "1432.2002")):
                lines.append(f"set_output_delay {value} -clock [get_clocks {{clk_io}}] "
                             f"-{min_max} -add_delay [get_ports {{{bit}}}]")
    with open(os.path.join(folder, "nyl_route_ports.sdc"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")


# -----------------------------------------------------------------------------
# Run
# -----------------------------------------------------------------------------


def main():
    failed = 0
    with tempfile.TemporaryDirectory() as work:
        for number, (label, edits, kind, expected) in enumerate(CASES):
            text = SUMMARY
            for pattern, replacement in edits:
                text, count = re.subn(pattern, replacement, text, count=1, flags=re.MULTILINE)
                if count != 1:
                    raise SystemExit(f"test_check_reports: case '{label}' does not apply")

            folder = os.path.join(work, f"case{number}")
            os.mkdir(folder)
            summary = os.path.join(folder, "summary.txt")
            with open(summary, "w", encoding="utf-8") as handle:
                handle.write(text)
            write_reports(folder, kind)

            run = subprocess.run([sys.executable, CHECK, summary, "--reports", folder],
                                 capture_output=True, text=True, check=False)
            if expected is None:
                good = run.returncode == 0 and "check_reports: pass" in run.stdout
                want = "pass"
            else:
                good = run.returncode == 1 and expected in run.stdout
                want = f"fail with '{expected}'"
            print(f"{'ok' if good else 'WRONG':5} {label}")
            if not good:
                failed += 1
                print(f"      expected to {want}, got exit {run.returncode}:")
                print("".join(f"      {line}\n" for line in
                              (run.stdout + run.stderr).splitlines()), end="")

    print(f"test_check_reports: {len(CASES) - failed} of {len(CASES)} cases as expected")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
