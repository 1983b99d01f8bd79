#!/usr/bin/env python3
# ============================================================================
# header_check.py : generate the register header comparison sources
# ============================================================================
"""Writes a C name table of every object-like macro of the C register header,
compiled against the header itself, and a SystemVerilog include with one check
per software-visible define of the shared Verilog include."""

import argparse
import re
import subprocess
from pathlib import Path

# Define groups that software sees through the register header
VISIBLE = re.compile(
    r"^CFX_(REG_|APB_ADDR_W$|CONTROL_|STATUS_|IRQ_|LOGIN_CMD_|LOGIN_STATUS_|"
    r"LOGIN_OP_|LOGIN_ERR_|LOGIN_PARAM_W$|LP_|POLICY_|DROP_|CPL_|CMDERR_|LOSS_|"
    r"REFUSE_|CMD_|UNS_|HDR_|FLAG_|FLAGS_W$|CLASS_|RCTL_|ROUTING_|"
    r"TYPE_FCP_DEFAULT$|OX_ID_NONE$|RX_ID_NONE$|SCATTER_ENTRIES$|TX_FLAG_|TX_LENGTH_MAX$|"
    r"TX_STATUS_)")

# Engine-internal defines inside the visible groups
INTERNAL = re.compile(r"^CFX_UNS_SLOT_(W|INDEX|PHASE)$")

DEFINE = re.compile(r"^\s*`define\s+(CFX_\w+)\s+(\S+)")


def header_macros(cc, header):
    text = subprocess.run([cc, "-dM", "-E", "-x", "c", str(header)], check=True,
                          capture_output=True, text=True).stdout
    names = []
    for line in text.splitlines():
        match = re.match(r"#define\s+(CFX_\w+)(\(?)\s*(.*)$", line)
        if match and not match.group(2) and match.group(3):
            names.append(match.group(1))
    return sorted(names)


def verilog_defines(defs):
    found = []
    for line in Path(defs).read_text().splitlines():
        match = DEFINE.match(line)
        if match and VISIBLE.match(match.group(1)) and not INTERNAL.match(match.group(1)):
            found.append((match.group(1), match.group(2)))
    return found


def write_table(path, header, names):
    lines = [f'#include "{Path(header).resolve()}"', "#include <stdint.h>",
             "#include <string.h>", "",
             "typedef struct {", "  const char *name;", "  unsigned long long value;",
             "} cfx_header_entry;", "",
             "#ifdef __cplusplus", 'extern "C" {', "#endif", "",
             "static const cfx_header_entry cfx_header_table[] = {"]
    lines += [f'    {{"{name}", (unsigned long long)({name})}},' for name in names]
    lines += ["};", "",
              "#define CFX_HEADER_ENTRIES (int)(sizeof(cfx_header_table) / sizeof(cfx_header_table[0]))",
              "",
              "int cfx_header_count(void) { return CFX_HEADER_ENTRIES; }", "",
              "const char *cfx_header_name(int index) {",
              "  return (index >= 0 && index < CFX_HEADER_ENTRIES) ? cfx_header_table[index].name : \"\";",
              "}", "",
              "int cfx_header_lookup(const char *name, unsigned long long *value) {",
              "  for (int i = 0; i < CFX_HEADER_ENTRIES; i++) {",
              "    if (strcmp(cfx_header_table[i].name, name) == 0) {",
              "      *value = cfx_header_table[i].value;",
              "      return 1;",
              "    }",
              "  }",
              "  *value = 0;",
              "  return 0;",
              "}", "",
              "#ifdef __cplusplus", "}", "#endif"]
    Path(path).write_text("\n".join(lines) + "\n")


def write_checks(path, defines):
    lines = ["/* verilator lint_off UNUSEDSIGNAL */"]
    for index, (name, value) in enumerate(defines):
        if ":" in value:
            lines += [f"begin : check_{index}",
                      f"  logic [`{name}] field;",
                      f'  check_field("{name}", $left(field), $right(field));',
                      "end"]
        elif "'" in value:
            lines.append(f'check_value("{name}", 64\'(`{name}));')
        else:
            lines.append(f'check_plain("{name}", 64\'(`{name}));')
    lines.append(f"verilog_checked = {len(defines)};")
    lines.append("/* verilator lint_on UNUSEDSIGNAL */")
    Path(path).write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--defs", required=True)
    parser.add_argument("--header", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--cc", default="gcc")
    args = parser.parse_args()

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    write_table(out / "cfx_header_table.c", args.header, header_macros(args.cc, args.header))
    write_checks(out / "cfx_header_checks.svh", verilog_defines(args.defs))


if __name__ == "__main__":
    main()
