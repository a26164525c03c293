#!/usr/bin/env python3
import re
import sys

# One-bit outputs and these names must leave reset known. Wider payloads
# (addresses, ids, data) and one-bit fields of an interface with its own valid
# (done_write_o beside done_valid_o, m_axi_wlast_o beside m_axi_wvalid_o) are
# qualified by that valid, so an x there is listed only. A wide output with a
# valid of its own name is a payload too (bank_io_ready_o beside bank_io_ready_valid_o).
CONTROL_NAME = re.compile(r"valid|ready|pop|credit|mask|irq|init")


def is_control(name, width, valid_stems):
    if width and name.endswith("_o") and name[:-1] in valid_stems:
        return False
    if CONTROL_NAME.search(name):
        return True
    if width:
        return False
    return not any(name.startswith(stem) for stem in valid_stems)


def main():
    netlist, top = sys.argv[1], sys.argv[2]
    text = open(netlist).read()
    start = re.search(rf"^module {top}\s*\(", text, re.M)
    if start is None:
        sys.exit(f"error: module {top} not found in {netlist}")
    body = text[start.start():text.index("endmodule", start.start())]
    ports = re.findall(r"^\s*(input|output)\s*(\[\d+:\d+\])?\s*(\w+)\s*;", body, re.M)
    if not any(name == "clk_i" for _, _, name in ports) or not any(name == "rst_ni" for _, _, name in ports):
        sys.exit("error: clk_i or rst_ni not found")

    out = ["`timescale 1ps / 1ps", "module alq_netlist_tb;"]
    for direction, width, name in ports:
        out.append(f"  {'reg' if direction == 'input' else 'wire'} {width} {name};")
    out.append("  integer control_x = 0;")
    out.append(f"  {top} u_dut (")
    out.append(",\n".join(f"      .{name}({name})" for _, _, name in ports))
    out.append("  );")
    out.append("")
    out.append("  always #1041 clk_i = !clk_i;")
    out.append("")
    out.append("  initial begin")
    out.append("    clk_i = 1'b0;")
    out.append("    rst_ni = 1'b0;")
    for direction, _, name in ports:
        if direction == "input" and name not in ("clk_i", "rst_ni"):
            out.append(f"    {name} = '0;")
    out.append("    repeat (4) @(posedge clk_i);")
    out.append("    #100 rst_ni = 1'b1;")
    out.append("    repeat (3) @(posedge clk_i);")
    out.append("    #100;")
    valid_stems = [name[: -len("valid_o")] for direction, _, name in ports
                   if direction == "output" and name.endswith("valid_o") and name != "valid_o"]
    for direction, width, name in ports:
        if direction != "output":
            continue
        control = is_control(name, width, valid_stems)
        kind = "control" if control else "payload"
        out.append(f"    if (^{name} === 1'bx) begin")
        out.append(f'      $display("{kind} output {name} has x: %b", {name});')
        if control:
            out.append("      control_x = control_x + 1;")
        out.append("    end")
    out.append('    $display("control outputs with x: %0d", control_x);')
    out.append("    $finish;")
    out.append("  end")
    out.append("endmodule")
    print("\n".join(out))


if __name__ == "__main__":
    main()
