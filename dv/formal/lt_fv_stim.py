#!/usr/bin/env python3
# Random stimulus for the proof harness
import argparse
import json
import os
import random
import re
import subprocess
import sys


# Read the free inputs of the harness
def harness_inputs(path):
    inputs = []
    pattern = re.compile(r"^\s*input\s+logic\s*(\[\s*(\d+)\s*:\s*0\s*\])?\s*(pick_\w+)\s*,?\s*$")
    with open(path) as source:
        for line in source:
            match = pattern.match(line)
            if match:
                width = int(match.group(2)) + 1 if match.group(1) else 1
                inputs.append((match.group(3), width))
    return inputs


# Chance of a one on each bit of an input, the rest uniform
BIAS = {
    "pick_req": 0.6,
    "pick_rsp_ready": 0.7,
    "pick_prb_ready": 0.7,
    "pick_pack": 0.5,
    "pick_silent": 0.04,
    "pick_silent_store": 0.5,
    "pick_req_ready": 0.5,
    "pick_srsp_ready": 0.6,
    "pick_dn_ready": 0.6,
    "pick_fill": 0.4,
    "pick_comp": 0.4,
    "pick_snoop": 0.08,
    "pick_stash": 0.04,
    "pick_cfg_stash": 1.0,
    "pick_connect": 0.8,
    "pick_cfg_on": 0.5,
    "pick_stray_pack": 0.0,
    "pick_stray_fill": 0.0,
    "pick_stray_comp": 0.0,
}

# Prefetch picks, drawn only with --prefetch, so that they take no draws from the other states
PREFETCH_INPUTS = ("pick_pref", "pick_pref_part", "pick_pref_line")


# Yield the value changes of named harness signals in a VCD of the simulator, as name, value and
# the line read, and None at every time step
def vcd_changes(path, names):
    scope = []
    codes = {}
    with open(path) as trace:
        for line in trace:
            line = line.strip()
            if not line:
                continue
            if line[0] == "#":
                yield None
            elif line.startswith("$scope"):
                scope.append(line.split()[2])
            elif line.startswith("$upscope"):
                scope.pop()
            elif line.startswith("$var"):
                fields = line.split()
                name = ".".join(scope[1:] + [fields[4]])
                if name in names:
                    codes.setdefault(fields[3], []).append(name)
            elif line[0] == "b":
                value, code = line[1:].split()
                for name in codes.get(code, []):
                    yield name, value, line
            elif line[0] in "01xz":
                for name in codes.get(line[1:], []):
                    yield name, line[0], line


# Read the last value of named harness signals from a VCD of the simulator
def last_values(path, names, optional=()):
    values = {}
    for change in vcd_changes(path, names):
        if change is not None and not change[2].startswith("0x"):
            values[change[0]] = change[1]
    missing = [name for name in names if name not in values and name not in optional]
    if missing:
        sys.exit("lt_fv_stim: no value of " + ", ".join(missing) + " in " + path)
    return values


# Read named harness signals at every clock step of a VCD of the simulator
def step_values(path, names):
    current = {}
    steps = []
    clock = None
    for change in vcd_changes(path, set(names) | {"clk"}):
        if change is None:
            if current.get("clk") == "1" and clock != "1":
                steps.append(dict(current))
            clock = current.get("clk")
        else:
            current[change[0]] = change[1]
    if current.get("clk") == "1" and clock != "1":
        steps.append(dict(current))
    return steps


def split_fields(value, width, count):
    value = value.rjust(width * count, "0")
    return [int(value[len(value) - width * (index + 1):len(value) - width * index], 2)
            for index in range(count)]


# Width of the age counters of the harness
AGE_W = 14


# Print the content of a start state
def summary(path, name):
    wbb = "u_l2.g_bank[0].u_bank.u_evict.u_wbb."
    names = ["l1_state", "l1_open", "l1_age", "home_view", "snoop_open", "snoop_age", "stall_q",
             "settle_q", "cfg_on", "cfg_part", "cfg_mask", "cfg_stash", wbb + "valid_q", wbb + "sent_q",
             wbb + "probing_q", "wbb_addr"]
    # The allocation harness writes no register, so its set-up state is folded away
    optional = ("settle_q", "cfg_on", "cfg_part", "cfg_mask", "cfg_stash")
    values = last_values(path, names, optional)
    for signal in optional:
        values.setdefault(signal, "0")
    if any("x" in value or "z" in value for value in values.values()):
        sys.exit("lt_fv_stim: unknown values in the start state of " + path)
    letters = "ISEM"
    states = split_fields(values["l1_state"], 2, 8)
    opened = split_fields(values["l1_open"], 1, 8)
    ages = split_fields(values["l1_age"], AGE_W, 8)
    view = split_fields(values["home_view"], 2, 4)
    snoop_open = split_fields(values["snoop_open"], 1, 4)
    snoop_age = split_fields(values["snoop_age"], AGE_W, 4)
    valid = split_fields(values[wbb + "valid_q"], 1, 8)
    sent = split_fields(values[wbb + "sent_q"], 1, 8)
    probing = split_fields(values[wbb + "probing_q"], 1, 8)
    addresses = split_fields(values["wbb_addr"], 10, 8)
    print("formal: start state {}".format(name))
    for core in range(2):
        lines = " ".join(letters[states[core * 4 + line]] for line in range(4))
        requests = " ".join("id{}:{}".format(index, ages[core * 4 + index])
                            for index in range(4) if opened[core * 4 + index])
        print("  L1 {}: lines {}, requests open (age) {}".format(core, lines, requests or "none"))
    print("  home view of the L2: lines {}".format(" ".join("ISE?"[state] for state in view)))
    print("  snoops open (age): {}".format(" ".join(
        "line{}:{}".format(line, snoop_age[line]) for line in range(4) if snoop_open[line]) or "none"))
    print("  WBB entries: {}".format(" ".join(
        "{}:0x{:03x}{}{}".format(entry, addresses[entry], " probing" if probing[entry] else "",
                                 " sent" if sent[entry] else "")
        for entry in range(8) if valid[entry]) or "none"))
    print("  cycles without a finished request {}, mask window {}, override {} on partition {} mask {}, "
          "stash enables {}".format(int(values["stall_q"], 2), int(values["settle_q"], 2), values["cfg_on"],
                                    values["cfg_part"], values["cfg_mask"], values["cfg_stash"]))


# Draw the inputs of each step, bit by bit for the biased inputs
def draw_steps(inputs, seed, count, bias, fixed, masks):
    generator = random.Random(seed)
    steps = []
    for _ in range(count):
        value = 0
        offset = 0
        for name, width in inputs:
            if name in fixed:
                field = fixed[name] & ((1 << width) - 1)
            elif name in bias:
                field = 0
                for bit in range(width):
                    if generator.random() < bias[name]:
                        field |= 1 << bit
            else:
                field = generator.getrandbits(width)
            field &= masks.get(name, (1 << width) - 1)
            value |= field << offset
            offset += width
        steps.append({"bits": format(value, "0{}b".format(offset + 1))})
    return steps


# Write the steps as a witness, clock last
def write_witness(path, inputs, steps):
    signals = [{"path": ["\\" + name], "width": width, "offset": 0, "init_only": False}
               for name, width in inputs]
    signals.append({"path": ["\\clk"], "width": 1, "offset": 0, "init_only": False})
    witness = {"format": "Yosys Witness Trace", "generator": "lt_fv_stim",
               "clocks": [{"path": ["\\clk"], "edge": "posedge", "offset": 0}],
               "signals": signals, "steps": steps}
    with open(path, "w") as out:
        json.dump(witness, out, indent=1)


# Find the first prefixes after which every listed cover holds within the window, and of those
# take the one that reaches the last of them soonest
# The prover reaches a cover seen j steps after the prefix in about step j + 2 of the check, so
# the windows of the state list leave three steps to the depth of each cover task.
def first_prefix(steps, covers, after, within, lead):
    hits = {cover: [index for index, values in enumerate(steps)
                    if values.get("cov_" + cover[2:]) == "1"] for cover in covers}

    def offsets(start):
        found = {}
        for cover in covers:
            later = [index - start for index in hits[cover] if index >= start + lead]
            if not later or later[0] > within:
                return None
            found[cover] = later[0]
        return found

    for first in range(after, len(steps) - within):
        if offsets(first) is None:
            continue
        best = first
        for start in range(first, first + within + 1):
            found = offsets(start)
            if found is not None and max(found.values()) < max(offsets(best).values()):
                best = start
        return best, offsets(best)
    return None, {cover: len(hits[cover]) for cover in covers}


# Simulate seeds in turn until one reaches every listed cover in a window
def search(args, inputs, bias, fixed, masks):
    covers = args.find.split(",")
    work = os.path.splitext(args.output)[0]
    for seed in range(args.seed, args.seed + args.seeds):
        steps = draw_steps(inputs, seed, args.steps, bias, fixed, masks)
        write_witness(work + "_search.yw", inputs, steps)
        result = subprocess.run(
            ["yosys", "-q", "-p", "read_rtlil {}; sim -r {}_search.yw -q -hdlname -vcd {}_search.vcd".format(
                args.reset, work, work)], stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
        if result.returncode != 0:
            sys.exit("lt_fv_stim: the simulation of seed {} failed".format(seed))
        values = step_values(work + "_search.vcd", {"cov_" + cover[2:] for cover in covers})
        os.remove(work + "_search.vcd")
        start, found = first_prefix(values, covers, args.after, args.within, args.lead)
        if start is None:
            print("lt_fv_stim: seed {}, {} steps: no window of {} steps after step {} holds every cover "
                  "(steps with each: {})".format(seed, args.steps, args.within + 1, args.after, ", ".join(
                      "{} {}".format(cover, count) for cover, count in found.items())), flush=True)
            continue
        write_witness(args.output, inputs, steps[:start])
        print("lt_fv_stim: seed {}, prefix of {} steps, covers in the simulation after it: {}".format(
            seed, start, ", ".join("{} +{}".format(cover, step) for cover, step in found.items())),
            flush=True)
        return
    sys.exit("lt_fv_stim: FAIL no seed from {} to {} reaches every cover of {}".format(
        args.seed, args.seed + args.seeds - 1, args.output))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--steps", type=int)
    parser.add_argument("--summary", help="VCD of the simulated prefix")
    parser.add_argument("--name", default="")
    parser.add_argument("--set", action="append", default=[], help="NAME=PROBABILITY")
    parser.add_argument("--fix", action="append", default=[], help="NAME=VALUE for every step")
    parser.add_argument("--mask", action="append", default=[], help="NAME=VALUE, bits that may be one")
    parser.add_argument("--find", help="covers that the state must reach, c_NAME,c_NAME")
    parser.add_argument("--within", type=int, default=10, help="steps after the state to reach them")
    parser.add_argument("--after", type=int, default=0, help="first step at which the state may be")
    parser.add_argument("--lead", type=int, default=0, help="fewest steps from the state to a cover")
    parser.add_argument("--seeds", type=int, default=1, help="seeds to try from --seed on")
    parser.add_argument("--reset", help="elaborated harness in RTLIL, to simulate for --find")
    parser.add_argument("--prefetch", type=float, help="chance of a prefetch push in each step")
    parser.add_argument("--output")
    args = parser.parse_args()
    if args.summary:
        summary(args.summary, args.name)
        return
    if not (args.harness and args.seed is not None and args.steps and args.output):
        sys.exit("lt_fv_stim: --harness, --seed, --steps and --output are needed")
    if args.find and not args.reset:
        sys.exit("lt_fv_stim: --find needs --reset")

    bias = dict(BIAS)
    for item in args.set:
        name, value = item.split("=")
        bias[name] = float(value)
    fixed = {}
    if args.prefetch is None:
        fixed.update({name: 0 for name in PREFETCH_INPUTS})
    else:
        bias["pick_pref"] = args.prefetch
    for item in args.fix:
        name, value = item.split("=")
        fixed[name] = int(value, 0)
    masks = {}
    for item in args.mask:
        name, value = item.split("=")
        masks[name] = int(value, 0)
    inputs = harness_inputs(args.harness)
    if not inputs:
        sys.exit("lt_fv_stim: no pick inputs found in " + args.harness)

    # Search, or take the steps as given
    if args.find:
        search(args, inputs, bias, fixed, masks)
        return
    write_witness(args.output, inputs, draw_steps(inputs, args.seed, args.steps, bias, fixed, masks))
    print("lt_fv_stim: seed {}, {} steps, {} input bits to {}".format(
        args.seed, args.steps, sum(width for _, width in inputs), args.output))


if __name__ == "__main__":
    main()
