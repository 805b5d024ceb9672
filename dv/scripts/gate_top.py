#!/usr/bin/env python3
import argparse
import re
import sys

# Outputs whose every bit must be known after reset; the rest is data. The beamformer port's
# tlast has no reset and is read only with its tvalid, so it is data.
CONTROL_PORTS = ["s_axis_tready", "m_axis_tvalid", "m_axis_tlast", "m_axis_bf_tvalid",
                 "s_apb_pready", "s_apb_pslverr", "irq"]
DATA_PORTS = ["m_axis_tdata", "m_axis_bf_tdata", "m_axis_bf_tlast", "s_apb_prdata"]


def header_end(text):
    start = text.index("module euf_top")
    return text.index(");\n", text.index(") (", start)) + len(");\n")


def ports(header):
    found = re.findall(r"^\s*(input|output)\s+wire\s+(\[[^\]]+\])?\s*(\w+)\s*,?\s*$", header, re.M)
    return [(direction, width or "", name) for direction, width, name in found]


# The RTL array stays in place under its own names, so the bench's observation points and bound
# checkers still find it, but its outputs drive only the watcher. The netlist takes the same
# inputs and drives every output of the top.
def rewrite(text, netlist_module, params):
    for name, value in params.items():
        text, count = re.subn(rf"(parameter\s+{name}\s*=\s*)\d+", rf"\g<1>{value}", text, count=1)
        if count != 1:
            raise SystemExit(f"gate_top: no parameter {name} in the top")

    split = header_end(text)
    header, body = text[:split], text[split:]
    port_list = ports(header)
    outputs = [(width, name) for direction, width, name in port_list if direction == "output"]
    names = [name for _, name in outputs]
    unknown = sorted(set(names) - set(CONTROL_PORTS + DATA_PORTS))
    if unknown:
        raise SystemExit(f"gate_top: outputs without a class: {', '.join(unknown)}")
    missing = sorted(set(CONTROL_PORTS + DATA_PORTS) - set(names))
    if missing:
        raise SystemExit(f"gate_top: outputs not in the top: {', '.join(missing)}")

    for name in names:
        body = re.sub(rf"(?<![.\w]){name}\b", f"rtl_{name}", body)

    lines = ["", "  // RTL OUTPUTS"]
    lines += [f"  wire {width} rtl_{name};" if width else f"  wire rtl_{name};" for width, name in outputs]
    lines.append("")
    head = header + "\n".join(lines) + "\n"

    end = body.rindex("endmodule")
    gate = ["  // SIZE OF THE NETLIST"]
    checks = " || ".join(f"{name} != {value}" for name, value in params.items())
    gate.append(f"  if ({checks}) begin : gen_size_check")
    gate.append("    initial $fatal(1, \"gate netlist: the bench asks for another array size\");")
    gate.append("  end")
    gate.append("")
    gate.append("  // ROUTED NETLIST")
    gate.append(f"  {netlist_module} u_gates (")
    gate.append(",\n".join(f"      .{name}({name})" for _, _, name in port_list))
    gate.append("  );")
    gate.append("")
    gate.append("  // WATCHER")

    def concat(prefix, group):
        return "{" + ", ".join(f"{prefix}{name}" for name in group) + "}"

    gate.append("  euf_gate_watch #(")
    gate.append(f"      .CONTROL_W($bits({concat('', CONTROL_PORTS)})),")
    gate.append(f"      .DATA_W($bits({concat('', DATA_PORTS)}))")
    gate.append("  ) u_watch (")
    gate.append("      .clk(clk),")
    gate.append("      .rst_n(rst_n),")
    gate.append(f"      .rtl_control({concat('rtl_', CONTROL_PORTS)}),")
    gate.append(f"      .gate_control({concat('', CONTROL_PORTS)}),")
    gate.append(f"      .rtl_data({concat('rtl_', DATA_PORTS)}),")
    gate.append(f"      .gate_data({concat('', DATA_PORTS)})")
    gate.append("  );")
    gate.append("")
    return head + body[:end] + "\n".join(gate) + "\n" + body[end:]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True, help="RTL of the array top")
    parser.add_argument("--netlist-module", required=True)
    parser.add_argument("--params", nargs="*", default=[], help="NAME VALUE pairs of the netlist")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    if len(args.params) % 2:
        raise SystemExit("gate_top: --params takes name and value pairs")
    params = dict(zip(args.params[0::2], args.params[1::2]))

    with open(args.top) as handle:
        text = rewrite(handle.read(), args.netlist_module, params)
    with open(args.out, "w") as handle:
        handle.write(f"// Written by dv/scripts/gate_top.py from {args.top}; the outputs come from "
                     f"{args.netlist_module}.\n")
        handle.write(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
