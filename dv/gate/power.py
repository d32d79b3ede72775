#!/usr/bin/env python3

import argparse
import os
import re
import subprocess
import sys

SCOPE = "dbf_tb_top/g_cluster[0]/u_cluster"
TARGET_PERCENT = 5.0

# unit numbers of the clock gates, by instance
GATED_UNITS = {"u_mem": 1, "u_ntt": 2, "u_ewu": 3, "u_msa": 4, "u_aut": 5, "u_kxu": 6, "u_p2u": 7, "u_xch": 8}


def read_children(manifest):
    children = {}
    with open(manifest) as stream:
        for line in stream:
            fields = line.split()
            if fields:
                children[fields[0]] = list(zip(fields[1::2], [int(count) for count in fields[2::2]]))
    return children


def subtree(children, top):
    order = [top]
    for module in order:
        for child, _ in children.get(module, []):
            if child not in order:
                order.append(child)
    return order


def instances(netlist):
    # instance name of every child module placed in a netlist
    found = {}
    with open(netlist) as stream:
        for line in stream:
            match = re.match(r"^\s+(dbf_\w+)\s+\\?(\S+)\s+\($", line)
            if match:
                found[match.group(2)] = match.group(1)
    return found


def run_sta(args, env, log):
    with open(log, "w") as out:
        result = subprocess.run(args, env=env, stdout=out, stderr=subprocess.STDOUT)
    with open(log) as stream:
        text = stream.read()
    if result.returncode != 0 or "Error" in text:
        sys.exit("OpenSTA failed, see %s" % log)
    return text


def totals(text, what):
    # internal, switching, leakage and total power of the last report, in watts
    rows = re.findall(r"^Total\s+(\S+)\s+(\S+)\s+(\S+)\s+(\S+)", text, re.M)
    if not rows:
        sys.exit("no power report for %s" % what)
    return [float(value) for value in rows[-1]]


def unit_power(options, children, module, saif, scope, label):
    netlists = [os.path.join(options.split, "net", name + ".v") for name in subtree(children, module)]
    missing = [path for path in netlists if not os.path.isfile(path)]
    if missing:
        sys.exit("no netlist for %s" % " ".join(missing))
    env = dict(os.environ)
    env.update(GATE_LIBS=" ".join(options.libs), GATE_NETLISTS=" ".join([options.clock_gate] + netlists),
               GATE_TOP=module, GATE_SAIF=saif, GATE_SCOPE=scope)
    log = os.path.join(options.out, "%s.%s.log" % (label, module))
    text = run_sta([options.sta, "-no_splash", "-exit", options.tcl], env, log)
    if "Creating black box" in text:
        sys.exit("%s links with a black box, see %s" % (module, log))
    if saif:
        annotated = re.search(r"^saif\s+(\d+)", text, re.M)
        unannotated = re.search(r"^unannotated\s+(\d+)", text, re.M)
        if not annotated or not unannotated or int(annotated.group(1)) == 0:
            sys.exit("no activity annotation for %s, see %s" % (module, log))
        pins = int(annotated.group(1)) + int(unannotated.group(1))
        print("%s %s: activity on %s of %d pins" % (label, module, annotated.group(1), pins))
    return totals(text, module)


def leakage_by_module(options, children, top, label):
    # one OpenSTA run that links each module alone, parents before children
    order = subtree(children, top)
    parents = {module: set() for module in order}
    for module in order:
        for child, _ in children.get(module, []):
            parents[child].add(module)
    ordered = []
    pending = list(order)
    while pending:
        ready = [module for module in pending if parents[module] <= set(ordered)]
        if not ready:
            sys.exit("module hierarchy of %s has a loop" % top)
        ordered += ready
        pending = [module for module in pending if module not in ready]

    script = os.path.join(options.out, "%s.leakage.tcl" % label)
    with open(script, "w") as out:
        out.write("foreach lib {%s} { read_liberty $lib }\n" % " ".join(options.libs))
        out.write("read_verilog %s\n" % options.clock_gate)
        for module in ordered:
            out.write("read_verilog %s\n" % os.path.join(options.split, "net", module + ".v"))
            out.write("link_design %s\n" % module)
            out.write("set_power_activity -global -density 0 -duty 0.5\n")
            out.write("set_power_activity -input -density 0 -duty 0.5\n")
            out.write("puts \"module %s\"\n" % module)
            out.write("report_power -digits 6\n")
    text = run_sta([options.sta, "-no_splash", "-exit", script], dict(os.environ),
                   os.path.join(options.out, "%s.leakage.log" % label))
    own = {}
    for part in text.split("\nmodule ")[1:]:
        module = part.split()[0]
        own[module] = totals(part, module)[2]
    missing = [module for module in ordered if module not in own]
    if missing:
        sys.exit("no leakage report for %s" % " ".join(missing))

    total = {}
    for module in reversed(ordered):
        total[module] = own[module] + sum(count * total[child] for child, count in children.get(module, []))
    return total[top]


def length_of(enabled):
    return enabled[0][1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--split", required=True)
    parser.add_argument("--clock-gate", required=True)
    parser.add_argument("--tcl", required=True)
    parser.add_argument("--sta", default="sta")
    parser.add_argument("--out", required=True)
    parser.add_argument("--busy", required=True, help="activity file of the NTT-busy window")
    parser.add_argument("--quiesced", required=True, help="activity file of the quiesced window")
    parser.add_argument("--busy-log", required=True, help="log of the run that ends the NTT-busy window")
    parser.add_argument("--simulated", nargs="+", required=True, help="units simulated as netlists")
    parser.add_argument("--libs", nargs="+", required=True)
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)

    children = read_children(os.path.join(options.split, "modules.txt"))
    top = instances(os.path.join(options.split, "net", "dbf_cluster.v"))
    aon = [(name, module) for name, module in top.items() if module.startswith("dbf_cluster_aon")]
    core = [(name, module) for name, module in top.items() if module.startswith("dbf_cluster_core")]
    if len(aon) != 1 or len(core) != 1:
        sys.exit("the cluster netlist does not hold one always-on slice and one compute domain")
    aon_name, aon_module = aon[0]
    core_name, core_module = core[0]
    if aon_module not in options.simulated:
        sys.exit("the always-on slice must be simulated as a netlist")
    units = {name: module for name, module in instances(os.path.join(options.split, "net", core_module + ".v")).items()
             if module in children}

    enabled = {}
    with open(options.busy_log) as stream:
        for line in stream:
            match = re.match(r"activity window busy unit (\d+) clock enabled on (\d+) of (\d+) cycles", line)
            if match:
                enabled[int(match.group(1))] = (int(match.group(2)), int(match.group(3)))
    if len(enabled) != len(GATED_UNITS) + 1:
        sys.exit("no clock-enable counts in %s" % options.busy_log)

    rows = []
    leakage = {}
    uncounted = []

    # NTT-busy window
    busy_total = 0.0
    for name, module in sorted(units.items()):
        if module in options.simulated:
            scope = "%s/%s/%s/u_netlist" % (SCOPE, core_name, name)
            power = unit_power(options, children, module, options.busy, scope, "busy")
            rows.append(("busy", name, "activity", power))
        else:
            own = leakage_by_module(options, children, module, name)
            power = [0.0, 0.0, own, own]
            on, length = enabled[GATED_UNITS[name]] if name in GATED_UNITS else (length_of(enabled), length_of(enabled))
            if on == 0:
                rows.append(("busy", name, "leakage, off", power))
            else:
                rows.append(("busy", name, "leakage only", power))
                uncounted.append("%s (clock on %d of %d cycles)" % (name, on, length))
        leakage[name] = power[2]
        busy_total += power[3]
    core_own = leakage_by_module(options, {core_module: []}, core_module, "core")
    rows.append(("busy", "compute domain top level", "leakage only", [0.0, 0.0, core_own, core_own]))
    busy_total += core_own
    aon_scope = "%s/%s/u_netlist" % (SCOPE, aon_name)
    power = unit_power(options, children, aon_module, options.busy, aon_scope, "busy")
    rows.append(("busy", aon_name, "activity", power))
    busy_total += power[3]

    # The modulus table's constant multiplier is idle in the NTT-busy window
    # while the table runs on the cluster clock, so its power there shows how
    # well idle multiplier operands are held.
    idle = None
    tcu = [name for name, module in units.items() if module.startswith("dbf_tcu") and module in options.simulated]
    if tcu:
        const = [(name, module) for name, module in instances(os.path.join(options.split, "net",
                                                                           units[tcu[0]] + ".v")).items()
                 if module.startswith("dbf_tcu_const")]
        if len(const) != 1:
            sys.exit("no constant multiplier found in the modulus table")
        const_scope = "%s/%s/%s/u_netlist/%s" % (SCOPE, core_name, tcu[0], const[0][0])
        idle = unit_power(options, children, const[0][1], options.busy, const_scope, "idle")

    # quiesced window, with the compute domain switched off
    power = unit_power(options, children, aon_module, options.quiesced, aon_scope, "quiesced")
    rows.append(("quiesced", aon_name, "activity", power))
    quiesced_total = power[3]
    core_leakage = core_own + sum(leakage.values())

    print("%-9s %-26s %-13s %12s %12s %12s %12s" % ("window", "part", "counted", "internal W", "switching W",
                                                   "leakage W", "total W"))
    for window, part, counted, values in rows:
        print("%-9s %-26s %-13s %12.4e %12.4e %12.4e %12.4e" % ((window, part, counted) + tuple(values)))
    print("compute-domain leakage if it were left powered: %.4e W" % core_leakage)
    if uncounted:
        print("dynamic power not counted, units clocked in the NTT-busy window but simulated as RTL: %s" %
              ", ".join(uncounted))

    if idle:
        print("idle constant multiplier of the modulus table, clock enabled, NTT-busy window: internal %.4e W, "
              "switching %.4e W, leakage %.4e W" % tuple(idle[:3]))
    else:
        print("idle constant multiplier of the modulus table: not measured, the table is simulated as RTL")

    ratio = 100.0 * quiesced_total / busy_total
    bound = ", lower bound" if uncounted else ""
    print("FIGURE NTT-busy power of the reduced cluster%s: measured %.4e W" % (bound, busy_total))
    print("FIGURE quiesced power of the reduced cluster, compute domain switched off: measured %.4e W" %
          quiesced_total)
    bound = ", upper bound" if uncounted else ""
    print("FIGURE quiesced over NTT-busy power%s: measured %.3f%%, target %.2f%%" % (bound, ratio, TARGET_PERCENT))
    print("FIGURE quiesced over NTT-busy power with the compute domain's leakage%s: measured %.3f%%, target %.2f%%" %
          (bound, 100.0 * (quiesced_total + core_leakage) / busy_total, TARGET_PERCENT))
    if ratio >= TARGET_PERCENT:
        sys.exit("quiesced power is not under %.0f%% of NTT-busy power" % TARGET_PERCENT)


if __name__ == "__main__":
    main()
