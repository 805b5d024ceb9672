#!/usr/bin/env python3
import argparse
import re
import sys

# Control outputs whose every bit must be known after reset; the rest is data.
CONTROL_PORTS = ["s_axis_tready", "m_axis_tvalid", "m_axis_tlast", "link_in_credit", "link_out_la",
                 "ntf_node", "st_halted", "st_commit_taken", "st_commit_refused",
                 "st_commit_applied", "round_count", "skip_count", "ptr_ts", "ptr_group",
                 "act_cfg", "v1_req_ready", "ev_irq"]
DATA_PORTS = ["m_axis_tdata"]
LINKS = 4


def output_ports(tile_text):
    return re.findall(r"^\s*output\s+wire\s+(?:\[[^\]]+\]\s*)?(\w+)\s*,?\s*$", tile_text, re.M)


def split_ports(names):
    known = set(CONTROL_PORTS + DATA_PORTS + ["link_out_flit", "v1_rsp_flit"])
    unknown = [name for name in names if name not in known]
    if unknown:
        raise SystemExit(f"gate_top: tile outputs without a class: {', '.join(unknown)}")


# The RTL tile stays in place under its own name, so the bench's observation points and bound
# checkers still find it, but its outputs drive only the watcher. The netlist takes the same
# inputs and drives the array.
def rewrite(top_text, outputs, gate_tile, netlist_module):
    start = top_text.index("      euf_tile #(")
    end = top_text.index("      );\n", start) + len("      );\n")
    block = top_text[start:end]
    port_part = block[block.index(") u_tile ("):]
    connections = dict(re.findall(r"^\s*\.(\w+)\((.*)\),?\s*$", port_part, re.M))
    missing = [name for name in outputs if name not in connections]
    if missing:
        raise SystemExit(f"gate_top: outputs not connected by name: {', '.join(missing)}")

    lines = ["      // RTL TILE OUTPUTS"]
    for name in outputs:
        lines.append(f"      wire [$bits({connections[name]})-1:0] rtl_{name};")
    split = block.index(") u_tile (")
    rtl_ports = block[split:]
    for name in outputs:
        rtl_ports = re.sub(rf"(\.{name}\()(.*)(\),?\s*)$", rf"\g<1>rtl_{name}\g<3>", rtl_ports,
                           count=1, flags=re.M)
    rtl_block = block[:split] + rtl_ports
    lines.append("")
    lines.append(rtl_block.rstrip("\n"))
    lines.append("")

    # netlist and watcher
    lines.append(f"      if (t == {gate_tile}) begin : gen_gates")
    for name in outputs:
        lines.append(f"        wire [$bits({connections[name]})-1:0] gate_{name};")
    lines.append("")
    lines.append(f"        {netlist_module} u_gates (")
    ports = []
    for name, expr in connections.items():
        ports.append(f"            .{name}(gate_{name})" if name in outputs else f"            .{name}({expr})")
    lines.append(",\n".join(ports))
    lines.append("        );")
    lines.append("")
    for name in outputs:
        lines.append(f"        assign {connections[name]} = gate_{name};")
    lines.append("")

    def concat(prefix, names, extra):
        parts = [f"{prefix}_{name}" for name in names] + [part.format(p=prefix) for part in extra]
        return "{" + ", ".join(parts) + "}"

    link_control = [f"{{p}}_link_out_flit[{link}*LNK_W+:`EUF_LF_CTRL_W]" for link in range(LINKS)]
    link_data = [f"{{p}}_link_out_flit[{link}*LNK_W+`EUF_LF_CTRL_W+:FLIT_W]" for link in range(LINKS)]
    rsp_control = ["{p}_v1_rsp_flit[`EUF_LF_VALID]"]
    rsp_data = ["{p}_v1_rsp_flit[RSP_W-1:`EUF_LF_VALID+1]"]
    control = {p: concat(p, CONTROL_PORTS, link_control + rsp_control) for p in ("rtl", "gate")}
    data = {p: concat(p, DATA_PORTS, link_data + rsp_data) for p in ("rtl", "gate")}
    lines.append("        euf_gate_watch #(")
    lines.append(f"            .CONTROL_W($bits({control['rtl']})),")
    lines.append(f"            .DATA_W($bits({data['rtl']}))")
    lines.append("        ) u_watch (")
    lines.append("            .clk(clk),")
    lines.append("            .rst_n(tile_rst_n[t]),")
    lines.append(f"            .rtl_control({control['rtl']}),")
    lines.append(f"            .gate_control({control['gate']}),")
    lines.append(f"            .rtl_data({data['rtl']}),")
    lines.append(f"            .gate_data({data['gate']})")
    lines.append("        );")
    lines.append("      end else begin : gen_rtl")
    for name in outputs:
        lines.append(f"        assign {connections[name]} = rtl_{name};")
    lines.append("      end")
    return top_text[:start] + "\n".join(lines) + "\n" + top_text[end:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="RTL of the array top")
    parser.add_argument("--tile", required=True, help="RTL of the tile, for its port list")
    parser.add_argument("--gate-tile", type=int, required=True)
    parser.add_argument("--netlist-module", required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.tile) as handle:
        outputs = output_ports(handle.read())
    split_ports(outputs)
    with open(args.top) as handle:
        text = rewrite(handle.read(), outputs, args.gate_tile, args.netlist_module)
    with open(args.out, "w") as handle:
        handle.write(f"// Written by dv/scripts/gate_top.py from {args.top}; tile {args.gate_tile} is a netlist.\n")
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
