#!/usr/bin/env python3
# Netlist wrapper for the top-level testbench

import argparse
import re
import sys

# Nets inside pgw_top that the testbench reads by name
WATCHED_NETS = (
    "chan_eye_row_we",
    "chan_eye_row_addr",
    "chan_eye_row_data",
    "chan_eye_row_clear",
    "chan_eye_req",
    "chan_eye_trials",
    "chan_eye_cancel",
    "eye_row_lock",
    "eye_done",
    "eye_res_row",
    "eye_res_col",
    "eye_res_max",
    "eye_res_no_eye",
)
# The testbench's mirror check, the race tests' window timer, the store write
# test and the restart test at the run's finish read these channel nets, which
# the flat netlist does not keep. The wrapper declares them undriven so that
# the testbench builds, and gls.sh refuses a row that turns the mirror check
# on, times the tracking windows or the store write, or waits for the
# sequencer's finish.
MIRROR_STUB = [
    "  // Channel nets of the mirror check, left undriven",
    "  genvar ch;",
    "  generate",
    "    for (ch = 0; ch < NUM_CH; ch = ch + 1) begin : g_chan",
    "      pgw_gls_chan_nets #(",
    "          .NUM_RANK(NUM_RANK)",
    "      ) u_chan ();",
    "    end",
    "  endgenerate",
]
MIRROR_STUB_MODULES = [
    "module pgw_gls_chan_nets #(",
    "    parameter integer NUM_RANK = 1",
    ") ();",
    "",
    '  `include "pgw_defs.vh"',
    "",
    "  wire [PGW_VCODE_W-1:0] csr_vref_ca_boot;",
    "  wire [PGW_VCODE_W-1:0] csr_vref_dq_boot;",
    "",
    "  pgw_gls_dly_nets #(",
    "      .NUM_RANK(NUM_RANK)",
    "  ) u_dly ();",
    "",
    "  pgw_gls_trk_nets u_trk ();",
    "",
    "  pgw_gls_seq_nets u_seq ();",
    "",
    "endmodule",
    "",
    "module pgw_gls_seq_nets ();",
    "",
    "  wire seq_init_done;",
    "",
    "  pgw_gls_res_nets u_res ();",
    "",
    "endmodule",
    "",
    "module pgw_gls_res_nets ();",
    "",
    "  wire store_go_write;",
    "  wire store_go_restore;",
    "  wire store_busy;",
    "",
    "endmodule",
    "",
    "module pgw_gls_trk_nets ();",
    "",
    "  wire dfi_upd_go;",
    "  wire [7:0] trk_upd_len;",
    "  wire trk_cmd_valid;",
    "  wire cmd_ready;",
    "  wire trk_upd_done;",
    "",
    "endmodule",
    "",
    "module pgw_gls_dly_nets #(",
    "    parameter integer NUM_RANK = 1",
    ") ();",
    "",
    '  `include "pgw_defs.vh"',
    "",
    "  wire [NUM_RANK*4*PGW_VCODE_W-1:0] dly_mirror_flat;",
    "",
    "endmodule",
    "",
]
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(\[\d+:\d+\]\s+)?(\w+)\s*;")


WIRE_LINE = re.compile(r"^\s*wire\s+(?:\[(\d+):(\d+)\]\s+)?(\\?[^\s;]+)\s*;")


def declared_wires(text):
    """Map each wire of the netlist's top to its width, bits of vectors by name."""
    wires = {}
    for line in text.splitlines():
        match = WIRE_LINE.match(line)
        if match:
            msb, lsb, name = match.groups()
            wires[name] = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
    return wires


def find_net(wires, name):
    """Return the expression of a watched net in the netlist and its width."""
    if name in wires:
        return f"u_gates.{name}", wires[name]
    bits = []
    while f"\\{name}[{len(bits)}]" in wires:
        bits.append(len(bits))
    if bits:
        return "{" + ", ".join(f"u_gates.\\{name}[{bit}] " for bit in reversed(bits)) + "}", len(bits)
    return None, 0


def main():
    parser = argparse.ArgumentParser(description="wrap a pgw_top netlist for the top-level testbench")
    parser.add_argument("netlist")
    parser.add_argument("--num-ch", type=int, required=True)
    parser.add_argument("--num-rank", type=int, required=True)
    parser.add_argument("--gates", required=True, help="netlist copy with the top renamed")
    parser.add_argument("--wrapper", required=True)
    args = parser.parse_args()

    with open(args.netlist, encoding="utf-8") as handle:
        text = handle.read()

    # Rename the netlist's top
    renamed, count = re.subn(r"^module pgw_top\s*\(", "module pgw_top_gates(", text, flags=re.MULTILINE)
    if count != 1:
        print(f"ERROR: {args.netlist} has {count} modules named pgw_top")
        return 1
    with open(args.gates, "w", encoding="utf-8") as handle:
        handle.write("// Netlist copy with its top renamed, written by tools/gls_wrap.py\n")
        handle.write(renamed)

    # Take the ports of the top
    top = text[text.index("module pgw_top") :]
    top = top[: top.index("endmodule")]
    ports = []
    for line in top.splitlines():
        match = PORT_LINE.match(line)
        if match:
            ports.append((match.group(1), (match.group(2) or "").strip(), match.group(3)))
    if not ports:
        print(f"ERROR: no ports found in {args.netlist}")
        return 1

    # Find the watched nets
    watched = []
    wires = declared_wires(top)
    for name in WATCHED_NETS:
        expression, width = find_net(wires, name)
        if expression is None:
            print(f"ERROR: the netlist has no net {name}, which the testbench reads")
            return 1
        watched.append((name, expression, width))

    lines = [
        "// Netlist wrapper for the top-level testbench, written by tools/gls_wrap.py",
        "",
        "module pgw_top #(",
        f"    parameter integer NUM_CH = {args.num_ch},",
        f"    parameter integer NUM_RANK = {args.num_rank}",
        ") (",
    ]
    lines += [f"    {direction} wire {width + ' ' if width else ''}{name}," for direction, width, name in ports]
    lines[-1] = lines[-1].rstrip(",")
    lines += [");", ""]
    lines += ["  // Refuse a build other than the netlist's own"]
    lines += ["  initial begin"]
    lines += [f"    if (NUM_CH != {args.num_ch} || NUM_RANK != {args.num_rank}) begin"]
    lines += [f'      $fatal(1, "pgw_top netlist of NUM_CH={args.num_ch} NUM_RANK={args.num_rank} given NUM_CH=%0d NUM_RANK=%0d", NUM_CH, NUM_RANK);']
    lines += ["    end", "  end", ""]
    lines += ["  pgw_top_gates u_gates ("]
    lines += [f"      .{name}({name})," for _, _, name in ports]
    lines[-1] = lines[-1].rstrip(",")
    lines += ["  );", ""]
    lines += ["  // Nets that the testbench reads by name"]
    for name, expression, width in watched:
        lines.append(f"  wire [{width - 1}:0] {name} = {expression};")
    lines += [""]
    lines += MIRROR_STUB
    lines += ["", "endmodule", ""]
    lines += MIRROR_STUB_MODULES
    with open(args.wrapper, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines))
    print(f"gls_wrap.py: {len(ports)} ports, {len(watched)} watched nets, wrapper {args.wrapper}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
