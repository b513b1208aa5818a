#!/usr/bin/env python3
# ============================================================================
# wd_gate_bench.py  Reset check bench built from a top's ports
# ============================================================================
# Usage: wd_gate_bench.py RTL_DIR TOP NETLIST BENCH [slang options]
#
# The qualifiers of a packed struct are its one-bit valid field if it has
# one, and otherwise its one-bit fields. Every other field of a struct with
# qualifiers is payload. A plain port is payload only when PAYLOAD lists it.
# All remaining output bits (plain ports, qualifiers and fields of structs
# with no one-bit field) are control outputs, which must be 0 or 1 in the
# last reset cycle and in every idle cycle. A control output whose name ends
# in ready, or in ready and a cycle suffix (_d), is a ready and must also be
# 0 in every reset cycle. A port that LEVELS lists holds state or answers a
# request in its cycle and is only checked known. Every other control output
# is a valid or request and must be 0 in every reset and idle cycle. Inputs
# are 0 in reset and idle cycles, except the fields that IDLE_INPUTS holds.
import json
import re
import subprocess
import sys
from pathlib import Path

RESET_CYCLES = 8
IDLE_CYCLES = 16

# Plain output ports that the port tables call payload, with their qualifiers
PAYLOAD = {
    "wd_lq": {
        "lq_mhu_miss_idx": "dc_mhu_miss[0:1].valid and sc_mhu_miss[0:1].valid",
    },
    "wd_rvt": {
        "rvt_lq_ckpt_tails_next": "a recovery to a row that a branch has taken",
        "rvt_sq_ckpt_tails_next": "a recovery to a row that a branch has taken",
    },
}

# Control outputs that are levels (state, or an answer qualified by the
# asker's valid) rather than valids or requests, each with what it holds
LEVELS = {
    "wd_lq": {
        "lq_top_alloc_d": "allocation of a decode group, no meaning in reset",
        "lq_top_tail_d": "tail pointer",
        "lq_eau_sc_busy": "stack-cache read ports the load queue takes next cycle",
        "lq_mhu_settled": "per-entry settled state, high for a free entry",
    },
    "wd_sq": {
        "sq_top_alloc_d": "allocation of a decode group, no meaning in reset",
        "sq_top_tail_d": "tail pointer",
        "sq_dtlb_drained": "no store in flight for an sfence",
        "sq_eau_inflight": "store-queue occupancy",
        "sq_eau_empty": "store queue and commit buffer empty",
        "cb_eau_probe_hit_d4": "answer to eau_cb_probe_d4 in its cycle",
    },
    "wd_eau": {
        "eau_top_fed_tail_d": "tail pointer",
    },
    "wd_dtlb": {
        "dtlb_eau_gen": "current micro-TLB generation",
    },
    "wd_mhu": {
        "mhu_cache_miss_rsp": "answer to a miss request in its cycle",
    },
    "wd_regs": {
        "regs_all_ctrl": "control register fields",
    },
}

# Input fields held at a value other than 0 in reset and idle cycles. The
# core leaves reset in machine mode, and a unit that keeps the privilege
# takes any other mode as a change of translation regime.
IDLE_INPUTS = {
    "wd_dtlb": {"core_dtlb_sys.priv": 3},
    "wd_eau": {"core_eau_sys.priv": 3},
}

rtl_dir, top, netlist, bench = sys.argv[1:5]
slang_options = sys.argv[5:]

# ----------------------------------------------------------------------------
# Port types from the RTL
# ----------------------------------------------------------------------------

ast_file = Path(bench).with_suffix(".json")
macros = Path(__file__).resolve().parent / "wd_macros_bb.sv"
subprocess.run(["slang", "--quiet", "-f", "wd_lsu.f", str(macros), "--top", top,
                "-DSYNTHESIS", "--ast-json", str(ast_file.resolve()),
                "--ast-json-detailed-types", *slang_options],
               cwd=rtl_dir, check=True)
ast = json.loads(ast_file.read_text())

by_address = {}


def index(node):
    if isinstance(node, dict):
        if "addr" in node:
            by_address.setdefault(str(node["addr"]), node)
        for value in node.values():
            index(value)
    elif isinstance(node, list):
        for value in node:
            index(value)


index(ast)


def resolve(node):
    if isinstance(node, str):
        node = by_address[node.split()[0]]
    while node["kind"] == "TypeAlias":
        node = resolve(node["target"])
    return node


def bounds(node):
    left, right = (int(x) for x in node["range"].strip("[]").split(":"))
    return left, right


def width(node):
    node = resolve(node)
    kind = node["kind"]
    if kind == "ScalarType":
        return 1
    if kind == "PredefinedIntegerType":
        return {"byte": 8, "shortint": 16, "int": 32, "longint": 64}[node["name"]]
    if kind == "EnumType":
        return width(node["baseType"])
    if kind == "PackedArrayType":
        left, right = bounds(node)
        return (abs(left - right) + 1) * width(node["elementType"])
    if kind == "PackedStructType":
        return sum(width(field["type"]) for field in node["members"])
    if kind == "PackedUnionType":
        return max(width(field["type"]) for field in node["members"])
    sys.exit(f"gate: no width rule for type kind {kind}")


def is_struct_array(node):
    node = resolve(node)
    while node["kind"] == "PackedArrayType":
        node = resolve(node["elementType"])
    return node["kind"] == "PackedStructType"


# Control slices of one value as (name, lsb, width)
def control_slices(node, name, lsb):
    node = resolve(node)
    if node["kind"] == "PackedStructType":
        fields = node["members"]
        single = [field for field in fields if width(field["type"]) == 1]
        valid = [field for field in single if field["name"] == "valid"]
        qualifiers = valid or single
        slices = []
        for field in fields:
            if qualifiers and field not in qualifiers:
                continue
            slices += control_slices(field["type"], f"{name}.{field['name']}",
                                     lsb + field["bitOffset"])
        return slices
    if node["kind"] == "PackedArrayType" and is_struct_array(node):
        left, right = bounds(node)
        step = width(node["elementType"])
        slices = []
        for position in range(abs(left - right) + 1):
            element = right + position if left >= right else right - position
            slices += control_slices(node["elementType"], f"{name}[{element}]",
                                     lsb + position * step)
        return slices
    return [(name, lsb, width(node))]


def find_top(node):
    if isinstance(node, dict):
        if node.get("kind") == "Instance" and node.get("name") == top:
            return node
        values = node.values()
    elif isinstance(node, list):
        values = node
    else:
        return None
    for value in values:
        found = find_top(value)
        if found:
            return found
    return None


ports = [member for member in find_top(ast["design"])["body"]["members"]
         if member["kind"] == "Port"]

# ----------------------------------------------------------------------------
# Port widths from the netlist
# ----------------------------------------------------------------------------

netlist_widths = {}
in_top = False
with open(netlist) as text:
    for line in text:
        if line.startswith("module "):
            in_top = re.match(rf"module \\?{re.escape(top)}\s*\(", line) is not None
        elif in_top:
            match = re.match(r"\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\S+);", line)
            if match:
                high, low = match.group(2, 3)
                netlist_widths[match.group(4)] = int(high) - int(low) + 1 if high else 1
            elif line.startswith("endmodule"):
                break

rtl_widths = {port["name"]: width(port["type"]) for port in ports}
if rtl_widths != netlist_widths:
    for name in sorted(set(rtl_widths) | set(netlist_widths)):
        if rtl_widths.get(name) != netlist_widths.get(name):
            print(f"gate: port {name} is {rtl_widths.get(name)} bits in the RTL "
                  f"and {netlist_widths.get(name)} in the netlist")
    sys.exit(1)

# ----------------------------------------------------------------------------
# Bench
# ----------------------------------------------------------------------------

inputs = [port for port in ports if port["direction"] == "In"
          and port["name"] not in ("clk_i", "rst_ni")]
outputs = [port for port in ports if port["direction"] == "Out"]
if len(inputs) + len(outputs) + 2 != len(ports):
    sys.exit("gate: a port is neither input nor output, or the clock or reset is missing")

# A payload entry that no longer names a plain output stops the check
payload = PAYLOAD.get(top, {})
plain_outputs = [port["name"] for port in outputs if not is_struct_array(port["type"])]
for name, qualifiers in payload.items():
    if name not in plain_outputs:
        sys.exit(f"gate: payload port {name} is not a plain output of {top}")
    print(f"gate: {name} is payload, qualified by {qualifiers}")

checks = []
by_port = {}
for port in outputs:
    if port["name"] not in payload:
        by_port[port["name"]] = control_slices(port["type"], port["name"], 0)
        checks += by_port[port["name"]]
control_bits = sum(bits for _, _, bits in checks)
if not checks:
    sys.exit(f"gate: {top} has no control output")

# A level entry that no longer names an output with control bits stops the
# check, so a renamed port cannot drop out of the table unnoticed
levels = LEVELS.get(top, {})
for name, meaning in levels.items():
    if not by_port.get(name):
        sys.exit(f"gate: level port {name} is not an output of {top} with control bits")
    print(f"gate: {name} is a level ({meaning})")

readies = [check for check in checks if re.search(r"(^|[_.])ready(_[a-z]\d*)?$", check[0])]
valids = [check for check in checks if check not in readies
          and check[0].split(".")[0].split("[")[0] not in levels]


# Input fields as (slice, value) for the bench
held = []
for path, value in IDLE_INPUTS.get(top, {}).items():
    name, field_name = path.split(".")
    port = next((port for port in inputs if port["name"] == name), None)
    node = resolve(port["type"]) if port else None
    if not node or node["kind"] != "PackedStructType":
        sys.exit(f"gate: idle input {path} is not a struct field of an input of {top}")
    field = next((field for field in node["members"] if field["name"] == field_name), None)
    if not field:
        sys.exit(f"gate: idle input {path} is not a struct field of an input of {top}")
    bits = width(field["type"])
    lsb = field["bitOffset"]
    held.append((f"{name}[{lsb + bits - 1}:{lsb}]", f"{bits}'d{value}"))
    print(f"gate: {path} is held at {value}")


def declare(kind, port):
    return f"  {kind} [{rtl_widths[port['name']] - 1}:0] {port['name']};"


def bits_of(name, lsb, bits):
    return f"{name.split('.')[0].split('[')[0]}[{lsb + bits - 1}:{lsb}]"


def task(header, condition, text, arguments, slices):
    body = []
    for name, lsb, bits in slices:
        value = bits_of(name, lsb, bits)
        body += [
            f"      if ({condition.format(value=value, bits=bits)}) begin",
            "        errors = errors + 1;",
            f"        $display(\"gate: {text}: %b\", {arguments}\"{name}\", {value});",
            "      end",
        ]
    return [f"  task {header};", "    begin", *body, "    end", "  endtask", ""]


name_width = max(len(port["name"]) for port in ports)
lines = [
    f"// Generated by syn/wd_gate_bench.py from the ports of {top}. Do not edit.",
    "`timescale 1ns / 1ps",
    "module wd_gate_bench;",
    "  reg clk_i;",
    "  reg rst_ni;",
    *(declare("reg ", port) for port in inputs),
    *(declare("wire", port) for port in outputs),
    "  integer errors;",
    "  integer cycle;",
    "",
    f"  {top} u_dut (",
    ",\n".join(f"    .{port['name']:<{name_width}} ({port['name']})" for port in ports),
    "  );",
    "",
    "  initial begin",
    "    clk_i = 1'b0;",
    "    forever #5 clk_i = ~clk_i;",
    "  end",
    "",
    *task("check_known(input integer at_cycle)", "^{value} === 1'bx",
          "cycle %0d %s unknown", "at_cycle, ", checks),
    *task("check_low(input integer at_cycle)", "{value} !== {bits}'d0",
          "reset cycle %0d %s not low", "at_cycle, ", readies + valids),
    *task("check_idle(input integer at_cycle)", "{value} !== {bits}'d0",
          "idle cycle %0d %s not low", "at_cycle, ", valids),
    "  initial begin",
    "    errors = 0;",
    "    rst_ni = 1'b0;",
    *(f"    {port['name']} = 0;" for port in inputs),
    *(f"    {target} = {value};" for target, value in held),
    "",
    f"    for (cycle = 1; cycle <= {RESET_CYCLES}; cycle = cycle + 1) begin",
    "      @(negedge clk_i);",
    "      check_low(cycle);",
    "    end",
    "    check_known(0);",
    "",
    "    rst_ni = 1'b1;",
    f"    for (cycle = 1; cycle <= {IDLE_CYCLES}; cycle = cycle + 1) begin",
    "      @(negedge clk_i);",
    "      check_known(cycle);",
    "      check_idle(cycle);",
    "    end",
    "",
    "    if (errors == 0)",
    f"      $display(\"gate: PASS {top}, {control_bits} control bits in {len(checks)} "
    f"fields known after {RESET_CYCLES} reset and {IDLE_CYCLES} idle cycles, "
    f"{len(valids)} valid fields low throughout, {len(readies)} ready fields "
    f"low in reset, {len(checks) - len(valids) - len(readies)} level fields\");",
    "    else",
    f"      $display(\"gate: FAIL {top}, %0d errors\", errors);",
    "    $finish;",
    "  end",
    "endmodule",
]
Path(bench).write_text("\n".join(lines) + "\n")
print(f"gate: {top} has {len(inputs)} inputs and {len(outputs)} outputs, "
      f"{control_bits} control bits in {len(checks)} fields ({len(valids)} valid, "
      f"{len(readies)} ready, {len(checks) - len(valids) - len(readies)} level), "
      f"{len(payload)} plain payload ports")
