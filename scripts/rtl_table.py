import subprocess


def write_case_rom(path, comments, module, ports, select, arms, note=None):
    """Write a module whose outputs come from one combinational case over select, then format it in place.
    Every arm line is indented to the case items, and note is a comment line above the always block."""
    lines = ["// " + comment for comment in comments]
    lines.append("module %s (" % module)
    lines += ["    %s," % port for port in ports[:-1]]
    lines += ["    %s" % ports[-1], ");", ""]
    if note is not None:
        lines.append("  // " + note)
    lines += ["  always @(*) begin", "    case (%s)" % select]
    lines += ["      " + arm for arm in arms]
    lines += ["    endcase", "  end", "", "endmodule", ""]

    with open(path, "w") as out:
        out.write("\n".join(lines))
    subprocess.run(["verible-verilog-format", "--inplace", path], check=True)
