#!/usr/bin/env python3
# ============================================================================
# wd_gate_bench.py  Reset check bench built from a top's ports
# ============================================================================
# Usage: wd_gate_bench.py RTL_DIR TOP NETLIST BENCH [slang options]
import json
import re
import subprocess
import sys
from pathlib import Path

RESET_CYCLES = 8
IDLE_CYCLES = 16

# ----------------------------------------------------------------------------
# Output classes
# ----------------------------------------------------------------------------

# Classes and the values they must show follow the Interface Specification,
# section 3 (its port tables and class table) and section 2.1. A struct row
# lists the struct's control fields, and every other field is payload,
# qualified by valid unless the specification names another qualifier. A
# plain payload port lists its qualifiers. Every output of the top needs a row.
#
#   valid    low in every reset and idle cycle
#   ready    low in every reset cycle, known in idle cycles
#   level    known from the last reset cycle on
#   payload  not checked
#
# unit     port                        class    control fields, or qualifiers
PORTS = """
wd_lq      lq_top_dec_ready_d          ready
wd_lq      lq_top_alloc_d              level    ld_valid st_valid
wd_lq      lq_top_tail_d               level
wd_lq      lq_core_ld_issue_ready      ready
wd_lq      lq_eau_dc_ready             ready
wd_lq      lq_eau_sc_busy              level
wd_lq      lq_dtlb_req                 valid    valid
wd_lq      lq_dc_index_e2              valid    valid
wd_lq      lq_dc_req_e3                valid    valid
wd_lq      lq_sc_rd_req                valid    valid
wd_lq      lq_sq_fwd_req_e3            valid    valid
wd_lq      lq_mhu_nc_req               valid    valid
wd_lq      lq_mhu_miss_idx             payload  dc_mhu_miss[0:1].valid sc_mhu_miss[0:1].valid
wd_lq      lq_mhu_settled              level
wd_lq      lq_core_result              valid    valid
wd_lq      lq_rvt_learn                valid    valid
wd_lq      lq_core_replay              valid    valid
wd_lq      lq_core_start_req           valid    valid
wd_sq      sq_top_dec_ready_d          ready
wd_sq      sq_top_alloc_d              level    ld_valid st_valid
wd_sq      sq_top_tail_d               level
wd_sq      sq_core_st_issue_ready      ready
wd_sq      sq_core_st_done             valid    valid
wd_sq      sq_rvt_learn                valid    valid
wd_sq      sq_dtlb_req                 valid    valid
wd_sq      sq_dtlb_drained             level
wd_sq      sq_lq_drained               level
wd_sq      sq_lq_fwd_rsp_e4            valid    valid
wd_sq      sq_all_resolve              valid    valid order_valid
wd_sq      sq_lq_data                  valid    valid
wd_sq      sq_eau_to_cb                valid
wd_sq      sq_eau_inflight             level
wd_sq      sq_eau_empty                level
wd_sq      cb_eau_probe_hit_d4         level
wd_sq      cb_dc_wr_req                valid    valid
wd_sq      cb_sc_wr_req                valid    valid
wd_sq      sq_dc_amo_req               valid    valid
wd_sq      sq_dc_resv_clear            valid
wd_sq      sq_mhu_nc_req               valid    valid
wd_sq      sq_core_start_req           valid    valid
wd_sq      sq_regs_buserr              valid    valid
wd_rvt     rvt_all_kill                valid    recover flush
wd_rvt     rvt_lq_ckpt_tails_next      payload  core_rvt_recover.valid
wd_rvt     rvt_sq_ckpt_tails_next      payload  core_rvt_recover.valid
wd_rvt     rvt_core_elim_t2            valid    valid
wd_rvt     rvt_eau_mem_t2              valid    valid
wd_rvt     rvt_regs_evt                valid    *
wd_mhu     mhu_cache_miss_rsp          level    accepted
wd_mhu     mhu_all_wake                valid    valid
wd_mhu     mhu_all_mshr_free           valid
wd_mhu     mhu_all_inval               valid    valid
wd_mhu     mhu_lq_nc_ready             ready
wd_mhu     mhu_sq_nc_ready             ready
wd_mhu     mhu_all_nc_rsp              valid    valid
wd_mhu     mhu_dc_coh_req              valid    valid
wd_mhu     mhu_dc_fill                 valid    valid
wd_mhu     mhu_dc_hold                 valid    valid
wd_mhu     mhu_dc_load_hold            valid    valid
wd_mhu     mhu_sc_coh_req              valid    valid
wd_mhu     mhu_sc_fill                 valid    valid
wd_mhu     mhu_sc_load_hold            valid    valid
wd_mhu     mhu_l2_req                  valid    valid
wd_mhu     mhu_l2_snp_ready            ready
wd_mhu     mhu_l2_srsp                 valid    valid
wd_mhu     mhu_l2_rsp_ready            ready
wd_mhu     mhu_l2_ack                  valid    valid
wd_eau     eau_top_fed_tail_d          level
wd_eau     eau_dtlb_refill_req         valid    valid
wd_eau     eau_core_claim_d4           valid    valid
wd_eau     eau_lq_claim_d4             valid    valid
wd_eau     eau_sc_rd_req               valid    valid
wd_eau     eau_sc_rd_kill              valid
wd_eau     eau_lq_dc_req               valid    valid
wd_eau     eau_cb_probe_d4             valid    valid
wd_eau     eau_regs_evt                valid    *
wd_sc      sc_lq_rd_rsp                valid    valid
wd_sc      sc_cb_wr_ready              ready
wd_sc      sc_cb_wr_rsp                valid    valid
wd_sc      sc_mhu_miss                 valid    valid
wd_sc      sc_mhu_coh_ready            ready
wd_sc      sc_mhu_coh_rsp              valid    valid
wd_sc      sc_mhu_fill_ready           ready
wd_sc      sc_mhu_fill_done            valid    valid
wd_sc      sc_mhu_victim               valid    valid
wd_dtlb    dtlb_lq_rsp                 valid    valid
wd_dtlb    dtlb_sq_rsp                 valid    valid
wd_dtlb    dtlb_eau_refill_rsp         valid    valid
wd_dtlb    dtlb_all_wake               valid
wd_dtlb    dtlb_eau_flush              valid    valid
wd_dtlb    dtlb_eau_gen                level
wd_dtlb    dtlb_core_sfence_done       valid
wd_dtlb    dtlb_ptw_req                valid    valid
wd_dc      dc_lq_rsp_e4                valid    valid
wd_dc      dc_cb_wr_ready              ready
wd_dc      dc_cb_wr_rsp                valid    valid
wd_dc      dc_sq_amo_ready             ready
wd_dc      dc_sq_amo_rsp               valid    valid
wd_dc      dc_mhu_miss                 valid    valid
wd_dc      dc_mhu_coh_ready            ready
wd_dc      dc_mhu_coh_rsp              valid    valid
wd_dc      dc_mhu_fill_ready           ready
wd_dc      dc_mhu_fill_done            valid    valid
wd_dc      dc_mhu_victim               valid    valid
wd_dc      dc_mhu_resv                 valid    valid look_start look set sc_start
wd_regs    regs_core_rsp               valid    valid
wd_regs    regs_all_ctrl               level    early_en elim_en
wd_regs    regs_core_buserr_irq        valid
wd_lsu     lsu_core_dec_ready_d        ready
wd_lsu     lsu_core_alloc_d            level    ld_valid st_valid
wd_lsu     lsu_core_elim_t2            valid    valid
wd_lsu     lsu_core_claim_d4           valid    valid
wd_lsu     lsu_core_ld_issue_ready     ready
wd_lsu     lsu_core_st_issue_ready     ready
wd_lsu     lsu_core_result             valid    valid
wd_lsu     lsu_core_st_done            valid    valid
wd_lsu     lsu_core_replay             valid    valid
wd_lsu     lsu_core_start_req          valid    valid
wd_lsu     lsu_core_sfence_done        valid
wd_lsu     lsu_core_reg_rsp            valid    valid
wd_lsu     lsu_core_buserr_irq         valid
wd_lsu     lsu_ptw_req                 valid    valid
wd_lsu     lsu_l2_req                  valid    valid
wd_lsu     lsu_l2_snp_ready            ready
wd_lsu     lsu_l2_srsp                 valid    valid
wd_lsu     lsu_l2_rsp_ready            ready
wd_lsu     lsu_l2_ack                  valid    valid
"""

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


# Control slices of one value as (name, lsb, width). A struct gives its
# listed fields, or every field for *.
def control_slices(node, name, lsb, fields):
    node = resolve(node)
    if node["kind"] == "PackedStructType":
        names = [field["name"] for field in node["members"]]
        unknown = sorted(set(fields) - set(names) - {"*"})
        if unknown:
            sys.exit(f"gate: {name} has no field {' '.join(unknown)}")
        return [(f"{name}.{field['name']}", lsb + field["bitOffset"], width(field["type"]))
                for field in node["members"] if "*" in fields or field["name"] in fields]
    if node["kind"] == "PackedArrayType" and is_struct_array(node):
        left, right = bounds(node)
        step = width(node["elementType"])
        slices = []
        for position in range(abs(left - right) + 1):
            element = right + position if left >= right else right - position
            slices += control_slices(node["elementType"], f"{name}[{element}]",
                                     lsb + position * step, fields)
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

# Every output needs exactly one row, and every row an output, so that a
# renamed or added port cannot pass unclassified
rows = {}
for line in PORTS.strip().splitlines():
    unit, name, kind, *fields = line.split()
    if unit == top:
        if name in rows or kind not in ("valid", "ready", "level", "payload"):
            sys.exit(f"gate: row of {name} repeated or of unknown class {kind}")
        rows[name] = (kind, fields)
output_names = [port["name"] for port in outputs]
unmatched = sorted(set(rows) ^ set(output_names))
for name in unmatched:
    print(f"gate: {name} has no row in the port classes" if name in output_names
          else f"gate: {name} of the port classes is not an output of {top}")
if unmatched:
    sys.exit(1)

checks = {"valid": [], "ready": [], "level": []}
for port in outputs:
    kind, fields = rows[port["name"]]
    struct = is_struct_array(port["type"])
    if kind == "payload":
        if struct:
            sys.exit(f"gate: {port['name']} is a struct, so it lists control fields")
        print(f"gate: {port['name']} is payload, qualified by {' and '.join(fields)}")
        continue
    if struct != bool(fields):
        sys.exit(f"gate: {port['name']} needs control fields exactly when it is a struct")
    slices = control_slices(port["type"], port["name"], 0, fields)
    if not slices:
        sys.exit(f"gate: {port['name']} has no control bits")
    checks[kind] += slices
    if kind == "level":
        print(f"gate: {port['name']} is a level")
valids, readies, levels = checks["valid"], checks["ready"], checks["level"]
checks = valids + readies + levels
control_bits = sum(bits for _, _, bits in checks)
payload = [name for name, (kind, _) in rows.items() if kind == "payload"]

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
    f"low in reset, {len(levels)} level fields\");",
    "    else",
    f"      $display(\"gate: FAIL {top}, %0d errors\", errors);",
    "    $finish;",
    "  end",
    "endmodule",
]
Path(bench).write_text("\n".join(lines) + "\n")
print(f"gate: {top} has {len(inputs)} inputs and {len(outputs)} outputs, "
      f"{control_bits} control bits in {len(checks)} fields ({len(valids)} valid, "
      f"{len(readies)} ready, {len(levels)} level), "
      f"{len(payload)} plain payload ports")
