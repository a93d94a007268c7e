#!/usr/bin/env python3
"""Reset check of a unit netlist in Icarus, and the summary over all units."""

import argparse
import json
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
TESTBENCH = os.path.join(HERE, "gls_reset_tb.sv")

RESETS = ("rst_n", "aresetn", "presetn")
QUIESCE = ("pipe_quiesce", "axi_quiesce", "reg_quiesce")

# Control outputs must be known in every checked cycle
CONTROL = {
    # csd_csr
    "pready", "irq", "csr_all_params",
    # csd_in
    "caml_tready", "camr_tready", "in_lbuf_pix_valid", "in_lbuf_line_valid",
    "in_all_sof_valid", "in_all_eof_valid", "in_all_now", "in_csr_period", "in_csr_period_valid",
    # csd_lbuf
    "lbuf_all_line_valid", "lbuf_interest_col_valid",
    "lbuf_gmatch_tile_gnt", "lbuf_gmatch_tile_rvalid",
    "lbuf_lmatch_tile_gnt", "lbuf_lmatch_tile_rvalid",
    "lbuf_synth_rd_gnt", "lbuf_synth_rd_rvalid", "lbuf_synth_meta_valid",
    # csd_interest
    "interest_gmatch_peak_valid", "interest_csr_mask_on",
    # csd_gmatch
    "gmatch_lbuf_tile_req", "gmatch_lbuf_hold", "gmatch_tstore_prior_req",
    "gmatch_lmatch_gres_valid",
    # csd_lmatch
    "lmatch_lbuf_tile_req", "lmatch_lbuf_hold", "lmatch_tstore_prior_req",
    "lmatch_dense_sparse_valid",
    # csd_tstore
    "tstore_gmatch_prior_valid", "tstore_lmatch_prior_valid",
    "axi_awvalid", "axi_wvalid", "axi_bready", "axi_arvalid", "axi_rready",
    # csd_dense
    "dense_lmatch_free", "dense_path_fused_valid", "dense_tstore_prior_valid",
    # csd_path
    "path_synth_avail",
    # csd_synth and csd_depth_out
    "synth_lbuf_meta_pop", "synth_lbuf_rd_req", "synth_lbuf_hold",
    "synth_path_rd_en", "synth_path_hold",
    "eye0_tvalid", "eye1_tvalid", "disp_tvalid", "cmd_tvalid", "depth_tstore_map_valid",
    # Event pulses, whose frame tag is a payload below
    "interest_csr_evt", "path_csr_evt", "depth_csr_evt", "in_csr_evt", "in_csr_evt_r",
    "dense_csr_evt", "synth_csr_evt", "tstore_csr_evt", "tstore_csr_evt_w", "gmatch_csr_evt",
    "lmatch_csr_evt", "lbuf_csr_evt",
}

# Payload outputs and their qualifiers: (output, bits, qualifier, reason).
# A payload must be known in every checked cycle in which its qualifier is not
# 0. The qualifier is a Verilog expression over the unit's ports. "[lane]"
# splits the payload into as many equal slices as that port has bits, slice i
# going with bit i, and "@n" takes the port's value n cycles earlier.
EVENT_FRAME = "frame tag of the event pulses, the first member of csd_evt_t"
PAYLOAD = [
    # csd_csr
    ("prdata", "", "psel && penable && pready && !pwrite",
     "APB read data, sampled when a read access completes"),
    ("pslverr", "", "psel && penable && pready",
     "APB response, sampled when an access completes"),
    # csd_in
    ("in_lbuf_pix", "", "in_lbuf_pix_valid", ""),
    ("in_lbuf_line", "", "in_lbuf_line_valid", ""),
    ("in_all_sof_frame", "", "in_all_sof_valid", "parity of the frame that starts"),
    ("in_all_eof", "", "in_all_eof_valid", ""),
    # csd_lbuf
    ("lbuf_all_line", "", "lbuf_all_line_valid", ""),
    ("lbuf_interest_col", "", "lbuf_interest_col_valid", ""),
    ("lbuf_gmatch_tile", "", "lbuf_gmatch_tile_rvalid", ""),
    ("lbuf_lmatch_tile", "", "lbuf_lmatch_tile_rvalid", ""),
    ("lbuf_synth_rd_data", "", "lbuf_synth_rd_rvalid[lane]", "one word per eye and camera"),
    ("lbuf_synth_meta", "", "lbuf_synth_meta_valid", ""),
    # csd_interest
    ("interest_gmatch_peak", "", "interest_gmatch_peak_valid", ""),
    # csd_gmatch
    ("gmatch_lbuf_tile_addr", "", "gmatch_lbuf_tile_req", ""),
    ("gmatch_tstore_prior_frame", "", "gmatch_tstore_prior_req", "sent with the request pulse"),
    ("gmatch_tstore_prior_row", "", "gmatch_tstore_prior_req", "sent with the request pulse"),
    ("gmatch_lmatch_gres", "", "gmatch_lmatch_gres_valid", ""),
    # csd_lmatch
    ("lmatch_lbuf_tile_addr", "", "lmatch_lbuf_tile_req", ""),
    ("lmatch_tstore_prior_frame", "", "lmatch_tstore_prior_req", "sent with the request pulse"),
    ("lmatch_tstore_prior_row", "", "lmatch_tstore_prior_req", "sent with the request pulse"),
    ("lmatch_dense_sparse", "", "lmatch_dense_sparse_valid", ""),
    # csd_tstore
    ("tstore_gmatch_prior", "", "tstore_gmatch_prior_valid", ""),
    ("tstore_lmatch_prior", "", "tstore_lmatch_prior_valid", ""),
    ("axi_awid", "", "axi_awvalid", ""),
    ("axi_awaddr", "", "axi_awvalid", ""),
    ("axi_awlen", "", "axi_awvalid", ""),
    ("axi_awsize", "", "axi_awvalid", ""),
    ("axi_awburst", "", "axi_awvalid", ""),
    ("axi_awcache", "", "axi_awvalid", ""),
    ("axi_awprot", "", "axi_awvalid", ""),
    ("axi_wdata", "", "axi_wvalid", ""),
    ("axi_wstrb", "", "axi_wvalid", ""),
    ("axi_wlast", "", "axi_wvalid", ""),
    ("axi_arid", "", "axi_arvalid", ""),
    ("axi_araddr", "", "axi_arvalid", ""),
    ("axi_arlen", "", "axi_arvalid", ""),
    ("axi_arsize", "", "axi_arvalid", ""),
    ("axi_arburst", "", "axi_arvalid", ""),
    ("axi_arcache", "", "axi_arvalid", ""),
    ("axi_arprot", "", "axi_arvalid", ""),
    # csd_dense
    ("dense_path_fused", "", "dense_path_fused_valid", ""),
    ("dense_tstore_prior", "", "dense_tstore_prior_valid", ""),
    # csd_path
    ("path_synth_rd_data", "", "synth_path_rd_en[lane]@1",
     "read data of each eye, PATH_RD_LAT = 1 cycle after its rd_en"),
    # csd_synth and csd_depth_out
    ("synth_lbuf_rd_addr", "", "synth_lbuf_rd_req[lane]", "one address per eye and camera"),
    ("synth_path_rd_addr", "", "synth_path_rd_en[lane]", "one address per eye"),
    ("eye0_tdata", "", "eye0_tvalid", ""),
    ("eye0_tuser", "", "eye0_tvalid", ""),
    ("eye0_tlast", "", "eye0_tvalid", ""),
    ("eye1_tdata", "", "eye1_tvalid", ""),
    ("eye1_tuser", "", "eye1_tvalid", ""),
    ("eye1_tlast", "", "eye1_tvalid", ""),
    ("disp_tdata", "", "disp_tvalid", ""),
    ("disp_tuser", "", "disp_tvalid", ""),
    ("disp_tlast", "", "disp_tvalid", ""),
    ("cmd_tdata", "", "cmd_tvalid", ""),
    ("cmd_tuser", "", "cmd_tvalid", ""),
    ("cmd_tlast", "", "cmd_tvalid", ""),
    ("depth_tstore_map", "", "depth_tstore_map_valid", ""),
    # Event frame tags
    ("interest_csr_evt", "14", "|interest_csr_evt[13:0]", EVENT_FRAME),
    ("path_csr_evt", "14", "|path_csr_evt[13:0]", EVENT_FRAME),
    ("depth_csr_evt", "14", "|depth_csr_evt[13:0]", EVENT_FRAME),
    ("in_csr_evt", "14", "|in_csr_evt[13:0]", EVENT_FRAME),
    ("in_csr_evt_r", "14", "|in_csr_evt_r[13:0]", EVENT_FRAME),
    ("dense_csr_evt", "14", "|dense_csr_evt[13:0]", EVENT_FRAME),
    ("synth_csr_evt", "14", "|synth_csr_evt[13:0]", EVENT_FRAME),
    ("tstore_csr_evt", "14", "|tstore_csr_evt[13:0]", EVENT_FRAME),
    ("tstore_csr_evt_w", "14", "|tstore_csr_evt_w[13:0]", EVENT_FRAME),
    ("gmatch_csr_evt", "14", "|gmatch_csr_evt[13:0]", EVENT_FRAME),
    ("lmatch_csr_evt", "14", "|lmatch_csr_evt[13:0]", EVENT_FRAME),
    ("lbuf_csr_evt", "14", "|lbuf_csr_evt[13:0]", EVENT_FRAME),
]

# Inputs that carry a short transfer, as expressions of the edge they are
# sampled by (drive_cycle). Every other input is held idle.
STIMULUS = {
    # csd_csr: read every word of the register map, setup on even edges and
    # access on odd ones, 56 reads from edge 8 to edge 119
    "psel": "drive_cycle >= 8 && drive_cycle < 120",
    "penable": "drive_cycle >= 8 && drive_cycle < 120 && drive_cycle % 2 == 1",
    "paddr": "(drive_cycle >= 8 && drive_cycle < 120) ? (drive_cycle - 8) / 2 * 4 : 0",
    # csd_tstore: one prior request from each matcher, frame 0 row 0
    "gmatch_tstore_prior_req": "drive_cycle == 10",
    "lmatch_tstore_prior_req": "drive_cycle == 40",
    # csd_in: the first line of a 32 x 16 frame on both cameras, black pixels
    # from edge 20 to edge 51
    "caml_tvalid": "drive_cycle >= 20 && drive_cycle <= 51",
    "camr_tvalid": "drive_cycle >= 20 && drive_cycle <= 51",
    "caml_tuser": "drive_cycle == 20",
    "camr_tuser": "drive_cycle == 20",
    "caml_tlast": "drive_cycle == 51",
    "camr_tlast": "drive_cycle == 51",
    "caml_tdata": "24'h080040",
    "camr_tdata": "24'h080040",
}

# Inputs driven differently in one unit, with the width they must have. The
# csd_in parameter sets carry the frame size of its line above (width and
# height lead csd_params_t, 10 and 9 bits at the layout size).
UNIT_STIMULUS = {
    ("csd_in", "csr_all_params"): (672, "{2{10'd32, 9'd16, 317'd0}}"),
    # The frame tags of the ten event sources and the parity beside the idle
    # start of frame are X, as their sources leave them while nothing pulses.
    ("csd_csr", "unit_csr_evt"): (150, "{10{1'bx, 14'd0}}"),
    ("csd_csr", "in_all_sof_frame"): (1, "1'bx"),
}

PORT_RE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;")
INITIAL_RE = re.compile(r"\binitial\b|^\s*(output\s+)?reg\b[^;=]*=")
CELL_RE = re.compile(r"\s*(\w+_ASAP7_75t_R|fakeram\w+|fakeregfile\w+)\s")
QUALIFIER_RE = re.compile(r"\b([A-Za-z_]\w*)(\[lane\])?(?:@(\d+))?")


def read_ports(netlist, unit):
    """Ports of the unit's module, in declaration order."""
    ports = []
    inside = False
    with open(netlist) as handle:
        for line in handle:
            if not inside:
                inside = re.match(r"\s*module\s+" + re.escape(unit) + r"\s*\(", line) is not None
                continue
            if re.match(r"\s*endmodule\b", line):
                break
            match = PORT_RE.match(line)
            if match:
                direction, msb, lsb, name = match.groups()
                width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                ports.append((direction, name, width))
    if not inside:
        raise RuntimeError(f"module {unit} not found in {netlist}")
    return ports


def plain(name):
    return name.lstrip("\\")


def base_name(name):
    """Port name without the element index of an unpacked array (csr_all_params[1])."""
    return re.sub(r"\[\d+\]$", "", plain(name))


def net(name):
    return "port_" + re.sub(r"\W", "_", plain(name))


def input_drive(unit, name, width):
    """Value of an input port: resets and quiesce follow the reset, sinks are ready."""
    if (unit, name) in UNIT_STIMULUS:
        expected, value = UNIT_STIMULUS[(unit, name)]
        if width != expected:
            raise RuntimeError(f"input {name} has {width} bits, its stimulus {expected}")
        return value
    if name in RESETS:
        return "reset_n"
    if name in QUIESCE:
        # The top's synchronizer drops quiesce together with the reset it leads.
        return "!reset_n"
    if name in STIMULUS:
        return STIMULUS[name]
    if name.endswith("ready"):
        return f"{width}'h" + format((1 << width) - 1, "x")
    return f"{width}'h0"


def parse_bits(bits, width):
    if not bits:
        return width - 1, 0
    msb, _, lsb = bits.partition(":")
    return int(msb), int(lsb or msb)


def classify(ports):
    """Checked parts of the outputs: control parts and qualified payload parts.

    Every bit of every output must fall in exactly one part, and a qualifier
    may name only ports of the unit, so that a new or renamed port fails here.
    """
    widths = {plain(name): width for _, name, width in ports}
    history = {}

    def qualifier(text, lane, payload):
        def replace(match):
            port, lanes, delay = match.groups()
            if port not in widths:
                raise RuntimeError(f"qualifier of {payload} names {port}, not a port")
            wire = net(port)
            if delay:
                history[port] = max(history.get(port, 0), int(delay))
                wire = f"past_{wire[5:]}[{delay}]"
            return f"{wire}[{lane}]" if lanes else wire
        return "(" + QUALIFIER_RE.sub(replace, text) + ")"

    parts = []
    unclassed = []
    for direction, name, width in ports:
        if direction != "output":
            continue
        rows = [row for row in PAYLOAD if row[0] == base_name(name)]
        covered = [False] * width
        for _, bits, text, reason in rows:
            msb, lsb = parse_bits(bits, width)
            if not 0 <= lsb <= msb < width or any(covered[lsb:msb + 1]):
                raise RuntimeError(f"payload bits {bits} of {plain(name)} overlap or exceed "
                                   f"its {width} bits")
            covered[lsb:msb + 1] = [True] * (msb - lsb + 1)
            lane_port = re.search(r"(\w+)\[lane\]", text)
            lanes = widths.get(lane_port.group(1), 0) if lane_port else 1
            if not lanes or (msb - lsb + 1) % lanes:
                raise RuntimeError(f"{plain(name)} does not split into the lanes of {text}")
            size = (msb - lsb + 1) // lanes
            for lane in range(lanes):
                low = lsb + lane * size
                label = plain(name) + (f"[{bits}]" if bits else "")
                if lanes > 1:
                    label += f"[lane{lane}]"
                parts.append(dict(name=label, port=plain(name), kind="payload",
                                  msb=low + size - 1, lsb=low,
                                  qualifier=text.replace("[lane]", f"[{lane}]"),
                                  condition=qualifier(text, lane, plain(name)), reason=reason))
        if all(covered):
            continue
        if base_name(name) not in CONTROL:
            unclassed.append(plain(name))
            continue
        # Control bits left beside a payload field are checked as runs
        start = None
        for bit in range(width + 1):
            if bit < width and not covered[bit]:
                start = bit if start is None else start
            elif start is not None:
                label = plain(name) + ("" if start == 0 and bit == width else
                                       f"[{bit - 1}:{start}]")
                parts.append(dict(name=label, port=plain(name), kind="control",
                                  msb=bit - 1, lsb=start, qualifier="", condition="1'b1",
                                  reason=""))
                start = None
    if unclassed:
        raise RuntimeError("outputs neither control nor paired with a qualifier: "
                           + ", ".join(unclassed))
    return parts, {port: (widths[port], depth) for port, depth in history.items()}


def write_binding(unit, ports, path):
    inputs = [port for port in ports if port[0] == "input"]
    outputs = [port for port in ports if port[0] == "output"]
    inouts = [port for port in ports if port[0] == "inout"]
    if inouts:
        raise RuntimeError("inout ports are not supported: " + ", ".join(p[1] for p in inouts))
    if not any(name == "clk" for _, name, _ in inputs):
        raise RuntimeError("no clk input")
    if not any(name in RESETS for _, name, _ in inputs):
        raise RuntimeError("no reset input")
    if not outputs:
        raise RuntimeError("no outputs")
    parts, history = classify(ports)

    def connect(name):
        return f".{name} " if name.startswith("\\") else f".{name}"

    lines = [f"  // {unit}, generated by dv/gls/gls_reset.py", ""]
    lines.append(f"  localparam int PARTS = {len(parts)};")
    lines.append("")
    for _, name, width in inputs:
        if name == "clk":
            continue
        lines.append(f"  wire [{width - 1}:0] {net(name)} = {input_drive(unit, name, width)};")
    for _, name, width in outputs:
        lines.append(f"  wire [{width - 1}:0] {net(name)};")
    for port, (width, depth) in history.items():
        lines.append(f"  logic [{width - 1}:0] past_{net(port)[5:]}[1:{depth}];")
    lines.append("")
    connections = []
    for _, name, _ in ports:
        connections.append(f"    {connect(name)}({'clk' if name == 'clk' else net(name)})")
    lines.append(f"  {unit} dut (")
    lines.append(",\n".join(connections))
    lines.append("  );")
    lines.append("")
    lines.append("  task automatic sample_outputs;")
    for index, part in enumerate(parts):
        value = f"{net(part['port'])}[{part['msb']}:{part['lsb']}]"
        lines.append(f"    sample({index}, {part['condition']} !== 1'b0, ^{value}, "
                     f"$sformatf(\"%b\", {value}));")
    lines.append("  endtask")
    lines.append("")
    lines.append("  task automatic shift_history;")
    for port, (width, depth) in history.items():
        for step in range(depth, 1, -1):
            lines.append(f"    past_{net(port)[5:]}[{step}] = past_{net(port)[5:]}[{step - 1}];")
        lines.append(f"    past_{net(port)[5:]}[1] = {net(port)};")
    lines.append("  endtask")
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    return len(inputs), len(outputs), parts


def strip_specify(path, out):
    """Copy of a macro model without its specify block.

    Icarus rejects the edge-sensitive path without a data source that the
    platform's fakeram models carry, and it ignores specify blocks in a
    zero-delay run anyway, so the block is dropped and nothing else changes.
    """
    with open(path) as handle:
        text = handle.read()
    stripped = re.sub(r"^\s*specify\b.*?^\s*endspecify\b[^\n]*\n", "", text, flags=re.S | re.M)
    if stripped == text:
        return path
    os.makedirs(out, exist_ok=True)
    copy = os.path.join(out, os.path.basename(path))
    with open(copy, "w") as handle:
        handle.write(stripped)
    return copy


def timed(command, log, timeout):
    """Run a command under /usr/bin/time; returns exit code, seconds and peak kB."""
    timing = log + ".time"
    full = ["/usr/bin/time", "-o", timing, "-f", "%e %M"] + command
    with open(log, "w") as handle:
        try:
            code = subprocess.run(full, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout).returncode
        except subprocess.TimeoutExpired:
            return None, float(timeout), None
    seconds, peak = None, None
    try:
        with open(timing) as handle:
            fields = handle.read().split()[-2:]
        seconds, peak = float(fields[0]), int(fields[1])
    except (OSError, ValueError, IndexError):
        pass
    return code, seconds, peak


def run(args):
    out = args.out
    os.makedirs(out, exist_ok=True)
    result_path = os.path.join(out, "result.json")
    error_path = os.path.join(out, "error.txt")
    for path in (result_path, error_path):
        if os.path.exists(path):
            os.remove(path)

    def fail(reason):
        with open(error_path, "w") as handle:
            handle.write(reason + "\n")
        print(f"FAIL gls-reset {args.unit}: {reason}")
        return 1

    # Inputs, and no initial value anywhere
    models = args.cells + args.macros
    if not args.cells:
        return fail("no cell models given (is FLOW_HOME set?)")
    for path in [args.netlist] + models:
        if not os.path.isfile(path):
            return fail(f"missing {path}")
    cells, macros = 0, 0
    for path in [args.netlist] + models:
        with open(path, errors="replace") as handle:
            for number, line in enumerate(handle, 1):
                if INITIAL_RE.search(line.split("//")[0]):
                    return fail(f"initial value in {path}:{number}")
                if path == args.netlist:
                    match = CELL_RE.match(line)
                    if match:
                        cells += 1
                        macros += match.group(1).startswith("fake")

    try:
        inputs, outputs, parts = write_binding(args.unit, read_ports(args.netlist, args.unit),
                                               os.path.join(out, "gls_unit.vh"))
    except (OSError, RuntimeError) as error:
        return fail(f"netlist ports: {error}")

    macro_models = [strip_specify(path, os.path.join(out, "models")) for path in args.macros]

    # Compile, then run
    image = os.path.join(out, "sim.vvp")
    compile_log = os.path.join(out, "iverilog.log")
    started = time.time()
    code, compile_s, compile_kb = timed(
        ["iverilog", "-g2012", "-o", image, "-s", "gls_reset_tb", "-I", out, TESTBENCH,
         args.netlist] + args.cells + macro_models, compile_log, args.timeout)
    if code != 0:
        reason = "time-out" if code is None else f"exit {code}"
        return fail(f"iverilog {reason}, see {compile_log}")
    run_log = os.path.join(out, "vvp.log")
    remaining = max(60, args.timeout - int(time.time() - started))
    code, run_s, run_kb = timed(["vvp", "-n", image], run_log, remaining)
    if os.path.exists(image):
        os.remove(image)
    if code != 0:
        reason = "time-out" if code is None else f"exit {code}"
        return fail(f"vvp {reason}, see {run_log}")

    # Results
    done = None
    first_x = {}
    counts = {}
    macro_warnings = 0
    with open(run_log, errors="replace") as handle:
        for line in handle:
            if line.startswith(("warning: ce_in=1", "warning: wen_in")):
                macro_warnings += 1
            fields = line.split()
            if fields[:2] == ["GLS", "x"]:
                first_x[int(fields[2])] = {"first": int(fields[4]), "value": fields[6]}
            elif fields[:2] == ["GLS", "part"]:
                counts[int(fields[2])] = {"checked": int(fields[4]), "unknown": int(fields[6]),
                                          "last": int(fields[8]),
                                          "unqualified_x": int(fields[10])}
            elif fields[:2] == ["GLS", "done"]:
                done = {"reset": int(fields[3]), "check_from": int(fields[5]),
                        "check_to": int(fields[6]), "part_count": int(fields[8]),
                        "unknown_parts": int(fields[10])}
    if done is None:
        return fail(f"no end of test in {run_log}")
    if done["part_count"] != len(parts) or sorted(counts) != list(range(len(parts))):
        return fail(f"{len(counts)} of {len(parts)} output parts reported in {run_log}")
    window = done["check_to"] - done["check_from"] + 1
    if window < 64:
        return fail("check window shorter than 64 cycles")

    unknown = []
    for index, part in enumerate(parts):
        part.pop("condition")
        part.update(counts[index])
        if part["kind"] == "control" and part["checked"] != window:
            return fail(f"control part {part['name']} checked in {part['checked']} of "
                        f"{window} cycles")
        if part["unknown"]:
            if index not in first_x:
                return fail(f"no first X cycle of {part['name']} in {run_log}")
            part.update(first_x[index])
            part["width"] = part["msb"] - part["lsb"] + 1
            part["unknown_bits"] = sum(part["value"].count(bit) for bit in "xXzZ")
            unknown.append(part)
    if len(unknown) != done["unknown_parts"]:
        return fail(f"testbench counts {done['unknown_parts']} unknown parts, "
                    f"log shows {len(unknown)}")

    payload = [part for part in parts if part["kind"] == "payload"]
    result = dict(unit=args.unit, passed=not unknown, inputs=inputs, outputs=outputs,
                  cells=cells, macros=macros,
                  compile_s=compile_s, compile_kb=compile_kb, run_s=run_s, run_kb=run_kb,
                  macro_warnings=macro_warnings,
                  control_parts=len(parts) - len(payload), payload_parts=len(payload),
                  payload_checked=sum(1 for part in payload if part["checked"]),
                  payload_unqualified_x=sum(1 for part in payload if part["unqualified_x"]),
                  unknown=unknown, parts=parts, **done)
    with open(result_path, "w") as handle:
        json.dump(result, handle, indent=1)
    verdict = "PASS" if result["passed"] else "FAIL"
    print(f"{verdict} gls-reset {args.unit}: {len(unknown)} of {len(parts)} output parts "
          f"unknown, compile {compile_s} s, run {run_s} s, "
          f"{max(compile_kb or 0, run_kb or 0)} kB")
    return 0


def describe(part, window):
    text = (f"{part['kind']} {part['name']} ({part['unknown_bits']} of {part['width']} bits) "
            f"X in {part['unknown']} of ")
    if part["kind"] == "control":
        text += f"{window} cycles"
    else:
        text += f"{part['checked']} cycles with {part['qualifier']}"
    return text + f", first {part['first']}, last {part['last']}"


def summary(args):
    status = 0
    rows = []
    for unit in args.units:
        result_path = os.path.join(args.build, unit, "result.json")
        error_path = os.path.join(args.build, unit, "error.txt")
        if os.path.exists(result_path):
            with open(result_path) as handle:
                result = json.load(handle)
            window = result["check_to"] - result["check_from"] + 1
            checked = (f"{result['control_parts']} control parts, payload checked in "
                       f"{result['payload_checked']} of {result['payload_parts']} parts and "
                       f"X with its qualifier low in {result['payload_unqualified_x']}")
            if result["passed"]:
                state = "PASS"
                detail = f"{checked}, all known in cycles {result['check_from']} to " \
                         f"{result['check_to']}"
            else:
                state = "FAIL"
                status = 1
                detail = f"{checked}; " + "; ".join(describe(part, window)
                                                   for part in result["unknown"])
            timing = (f"{result['compile_s']:.0f} s / {result['compile_kb'] // 1024} MB compile, "
                      f"{result['run_s']:.0f} s / {result['run_kb'] // 1024} MB run")
        else:
            state = "FAIL"
            status = 1
            timing = ""
            if os.path.exists(error_path):
                with open(error_path) as handle:
                    detail = handle.read().strip()
            else:
                detail = f"no result, no netlist build/synth/layout/{unit}/netlist.v or its synthesis failed"
        rows.append((unit, state, timing, detail))

    print("gls-reset: unit netlists (layout size) from X through reset")
    for unit, state, timing, detail in rows:
        print(f"{state} {unit:14} {timing:42} {detail}")
    failed = sum(1 for row in rows if row[1] != "PASS")
    print(f"gls-reset: {len(rows) - failed} of {len(rows)} units pass")
    return status


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    one = commands.add_parser("run")
    one.add_argument("--unit", required=True)
    one.add_argument("--netlist", required=True)
    one.add_argument("--out", required=True)
    one.add_argument("--cells", nargs="*", default=[])
    one.add_argument("--macros", nargs="*", default=[])
    one.add_argument("--timeout", type=int, default=14400)
    every = commands.add_parser("summary")
    every.add_argument("--build", required=True)
    every.add_argument("units", nargs="+")
    args = parser.parse_args()
    return run(args) if args.command == "run" else summary(args)


if __name__ == "__main__":
    sys.exit(main())
