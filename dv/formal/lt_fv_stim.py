#!/usr/bin/env python3
# Random stimulus for the proof harness
import argparse
import json
import random
import re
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
    "pick_connect": 0.8,
    "pick_cfg_on": 0.5,
    "pick_stray_pack": 0.0,
    "pick_stray_fill": 0.0,
    "pick_stray_comp": 0.0,
}


# Read the last value of named harness signals from a VCD of the simulator
def last_values(path, names, optional=()):
    scope = []
    codes = {}
    values = {}
    with open(path) as trace:
        for line in trace:
            line = line.strip()
            if line.startswith("$scope"):
                scope.append(line.split()[2])
            elif line.startswith("$upscope"):
                scope.pop()
            elif line.startswith("$var"):
                fields = line.split()
                name = ".".join(scope[1:] + [fields[4]])
                if name in names:
                    codes.setdefault(fields[3], []).append(name)
            elif line.startswith("b"):
                value, code = line[1:].split()
                for name in codes.get(code, []):
                    values[name] = value
            elif line and line[0] in "01xz" and not line.startswith("0x"):
                for name in codes.get(line[1:], []):
                    values[name] = line[0]
    missing = [name for name in names if name not in values and name not in optional]
    if missing:
        sys.exit("lt_fv_stim: no value of " + ", ".join(missing) + " in " + path)
    return values


def split_fields(value, width, count):
    value = value.rjust(width * count, "0")
    return [int(value[len(value) - width * (index + 1):len(value) - width * index], 2)
            for index in range(count)]


# Print the content of a start state
def summary(path, name):
    wbb = "u_l2.g_bank[0].u_bank.u_evict.u_wbb."
    names = ["l1_state", "l1_open", "l1_age", "home_view", "snoop_open", "snoop_age", "stall_q",
             "settle_q", "cfg_on", "cfg_part", "cfg_mask", wbb + "valid_q", wbb + "sent_q",
             wbb + "probing_q", "wbb_addr"]
    # The allocation harness writes no register, so its set-up state is folded away
    optional = ("settle_q", "cfg_on", "cfg_part", "cfg_mask")
    values = last_values(path, names, optional)
    for signal in optional:
        values.setdefault(signal, "0")
    if any("x" in value or "z" in value for value in values.values()):
        sys.exit("lt_fv_stim: unknown values in the start state of " + path)
    letters = "ISEM"
    states = split_fields(values["l1_state"], 2, 8)
    opened = split_fields(values["l1_open"], 1, 8)
    ages = split_fields(values["l1_age"], 8, 8)
    view = split_fields(values["home_view"], 2, 4)
    snoop_open = split_fields(values["snoop_open"], 1, 4)
    snoop_age = split_fields(values["snoop_age"], 8, 4)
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
    print("  cycles without a finished request {}, mask window {}, override {} on partition {} mask {}".format(
        int(values["stall_q"], 2), int(values["settle_q"], 2), values["cfg_on"], values["cfg_part"],
        values["cfg_mask"]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--harness")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--steps", type=int)
    parser.add_argument("--summary", help="VCD of the simulated prefix")
    parser.add_argument("--name", default="")
    parser.add_argument("--set", action="append", default=[], help="NAME=PROBABILITY")
    parser.add_argument("--fix", action="append", default=[], help="NAME=VALUE for every step")
    parser.add_argument("--output")
    args = parser.parse_args()
    if args.summary:
        summary(args.summary, args.name)
        return
    if not (args.harness and args.seed is not None and args.steps and args.output):
        sys.exit("lt_fv_stim: --harness, --seed, --steps and --output are needed")

    generator = random.Random(args.seed)
    bias = dict(BIAS)
    for item in args.set:
        name, value = item.split("=")
        bias[name] = float(value)
    fixed = {}
    for item in args.fix:
        name, value = item.split("=")
        fixed[name] = int(value, 0)

    # Order the signals as the witness lists them, clock last
    inputs = harness_inputs(args.harness)
    if not inputs:
        sys.exit("lt_fv_stim: no pick inputs found in " + args.harness)
    signals = [{"path": ["\\" + name], "width": width, "offset": 0, "init_only": False}
               for name, width in inputs]
    signals.append({"path": ["\\clk"], "width": 1, "offset": 0, "init_only": False})

    # Draw each step, bit by bit for the biased inputs
    steps = []
    for _ in range(args.steps):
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
            value |= field << offset
            offset += width
        steps.append({"bits": format(value, "0{}b".format(offset + 1))})

    witness = {"format": "Yosys Witness Trace", "generator": "lt_fv_stim",
               "clocks": [{"path": ["\\clk"], "edge": "posedge", "offset": 0}],
               "signals": signals, "steps": steps}
    with open(args.output, "w") as out:
        json.dump(witness, out, indent=1)
    print("lt_fv_stim: seed {}, {} steps, {} input bits to {}".format(
        args.seed, args.steps, offset, args.output))


if __name__ == "__main__":
    main()
