"""Prove that flops without an RTL name copy named reset flops from reset on."""

import gzip
import random
import re
import subprocess
import tempfile
from collections import defaultdict
from pathlib import Path

LANES = 64
CYCLES = 32
ROUNDS = 2000
PROOF_TIMEOUT = 1800
INSTANCE = re.compile(r"^\s+\\?(\S+)\s+\\?(\S+)\s+\(\s*$")
PIN = re.compile(r"^\s*\.(\w+)\((.*?)\),?\s*$")
ASSIGN = re.compile(r"^\s+assign\s+(.+?)\s*=\s*(.+?)\s*;\s*$")
CONSTANT = re.compile(r"^1'[bh]([01])$")
ALIAS = "assign"


def read_text(path):
    opener = gzip.open if path.suffix == ".gz" else open
    with opener(path, "rt") as text:
        return text.read()


def compile_function(text):
    """A liberty function of *, +, ! and parentheses as a Python expression on lane masks."""
    if not re.fullmatch(r"[\w\s!*+()]+", text):
        raise ValueError(f"unsupported function {text}")
    expression = re.sub(r"\b([A-Za-z_]\w*)\b", r"v['\1']", text)
    expression = re.sub(r"\b([01])\b", lambda match: "mask" if match.group(1) == "1" else "0",
                        expression)
    expression = expression.replace("!", "~").replace("*", "&").replace("+", "|")
    return eval(f"lambda v, mask: ({expression}) & mask")  # noqa: S307, checked above


def read_cells(lib_files):
    """Functions of the combinational cells and of the flops with one clock and no set or clear."""
    gates = {ALIAS: {"Y": compile_function("A")}}
    flops = {}
    for path in lib_files:
        text = read_text(path)
        for chunk in re.split(r"\n\s*cell\s*\(", text)[1:]:
            name = re.match(r'\s*"?(\w+)"?\s*\)', chunk).group(1)
            outputs = {}
            for pin in re.finditer(r'pin\s*\(\s*"?(\w+)"?\s*\)\s*\{', chunk):
                window = chunk[pin.end():pin.end() + 600]
                direction = re.search(r"direction\s*:\s*(\w+)", window)
                function = re.search(r'function\s*:\s*"([^"]*)"', window)
                if direction and direction.group(1) == "output" and function:
                    outputs[pin.group(1)] = function.group(1)
            flop = re.search(r"\bff\s*\(\s*(\w+)\s*,\s*(\w+)\s*\)\s*\{([^}]*)\}", chunk)
            if flop:
                body = flop.group(3)
                clocked = re.search(r'clocked_on\s*:\s*"(\w+)"', body)
                state = re.search(r'next_state\s*:\s*"([^"]*)"', body)
                if "clear" in body or "preset" in body or not clocked or not state or \
                        state.group(1).strip() not in ("D", "!D"):
                    continue
                kind = {
                    "clock": clocked.group(1),
                    "next": compile_function(state.group(1)),
                    "vars": flop.group(1, 2),
                    "outputs": {pin: compile_function(text) for pin, text in outputs.items()},
                }
                kind["output"] = flop_output(kind)
                flops[name] = kind
            elif outputs and "latch" not in chunk and "statetable" not in chunk:
                try:
                    gates[name] = {pin: compile_function(text) for pin, text in outputs.items()}
                except ValueError:
                    continue
    return gates, flops


def flop_output(kind):
    """The output pin that shows the stored D, and whether it shows it inverted."""
    for pin, function in kind["outputs"].items():
        stored = kind["next"]({"D": 1}, 1)
        value = function({kind["vars"][0]: stored, kind["vars"][1]: stored ^ 1}, 1)
        return pin, value == 0
    raise ValueError("flop without an output")


def parse_module(lines, with_pins=None):
    """Cells of a module's netlist lines, with their pins (only for the types that with_pins
    accepts, when it is given)."""
    cells = []
    cell = None
    for line in lines:
        alias = ASSIGN.match(line)
        if alias:
            cells.append({"type": ALIAS, "name": f"assign {alias.group(1)}",
                          "pins": {"A": alias.group(2), "Y": alias.group(1)}})
            continue
        instance = INSTANCE.match(line)
        if instance:
            cell = {"type": instance.group(1), "name": instance.group(2), "pins": {}}
            cells.append(cell)
            if with_pins and not with_pins(cell["type"]):
                cell = None
            continue
        pin = PIN.match(line)
        if cell is not None and pin:
            cell["pins"][pin.group(1)] = pin.group(2).strip()
        elif line.strip().startswith(");"):
            cell = None
    return cells


class Model:
    """Bit-parallel two-valued model of one netlist module, LANES runs at a time."""

    def __init__(self, cells, gates, flops):
        self.gates = gates
        self.flops = flops
        self.mask = (1 << LANES) - 1
        self.cells = cells
        self.registers = [cell for cell in cells if cell["type"] in flops]
        self.output = {cell["name"]: flops[cell["type"]]["output"] for cell in self.registers}
        self.driver = {}
        for index, cell in enumerate(cells):
            for pin in gates.get(cell["type"], {}):
                if pin in cell["pins"]:
                    self.driver[cell["pins"][pin]] = index
        self.order = []
        placed = set()
        for start, cell in enumerate(cells):
            if cell["type"] not in gates:
                continue
            stack = [(start, False)]
            while stack:
                index, expanded = stack.pop()
                if index in placed:
                    continue
                if expanded:
                    placed.add(index)
                    self.order.append(index)
                    continue
                stack.append((index, True))
                kind = gates[cells[index]["type"]]
                for pin, net in cells[index]["pins"].items():
                    if pin not in kind and net in self.driver and self.driver[net] not in placed:
                        stack.append((self.driver[net], False))

    def step(self, state, reset, rng):
        """Next state from a state, the given rst_n lanes and random other inputs."""
        mask = self.mask
        values = {"rst_n": reset}
        for cell in self.registers:
            pin, inverted = self.output[cell["name"]]
            if pin in cell["pins"]:
                values[cell["pins"][pin]] = state[cell["name"]] ^ (mask if inverted else 0)

        def value(net):
            if net not in values:
                constant = CONSTANT.match(net)
                if constant:
                    values[net] = mask if constant.group(1) == "1" else 0
                else:
                    values[net] = rng.getrandbits(LANES)
            return values[net]

        for index in self.order:
            cell = self.cells[index]
            kind = self.gates[cell["type"]]
            inputs = {pin: value(net) for pin, net in cell["pins"].items() if pin not in kind}
            for pin, function in kind.items():
                if pin in cell["pins"]:
                    values[cell["pins"][pin]] = function(inputs, mask)
        return {cell["name"]: value(cell["pins"]["D"]) for cell in self.registers}


def candidate_classes(model, copies, named, seed=1):
    """Classes of copies and named flops that agree after reset and keep agreeing.

    The first split follows the flops for CYCLES cycles after a reset, with rst_n low again in
    about one cycle of eight, and keeps the named flops that match a copy. Each later round
    starts from a random state in which the members of a class are equal and every other flop
    is free, as in the induction step of the proof, and splits every class whose members
    differ one cycle later.
    """
    rng = random.Random(seed)
    mask = model.mask
    state = {cell["name"]: rng.getrandbits(LANES) for cell in model.registers}
    traces = defaultdict(list)
    for cycle in range(CYCLES):
        low = rng.getrandbits(LANES) & rng.getrandbits(LANES) & rng.getrandbits(LANES)
        state = model.step(state, 0 if cycle == 0 else mask & ~low, rng)
        for name in copies + named:
            traces[name].append(state[name])
    groups = defaultdict(list)
    for name in copies + named:
        groups[tuple(traces[name])].append(name)
    classes = [group for group in groups.values()
               if len(group) > 1 and any(name in copies for name in group)]

    # The rounds need only the gates that feed the members
    members = {name for group in classes for name in group}
    cone = Model(cone_cells(model, members), model.gates, model.flops)
    for _ in range(ROUNDS):
        state = {cell["name"]: rng.getrandbits(LANES) for cell in cone.registers}
        for group in classes:
            shared = rng.getrandbits(LANES)
            for name in group:
                state[name] = shared
        following = cone.step(state, rng.getrandbits(LANES) | rng.getrandbits(LANES), rng)
        split = []
        for group in classes:
            parts = defaultdict(list)
            for name in group:
                parts[following[name]].append(name)
            split += [part for part in parts.values()
                      if len(part) > 1 and any(name in copies for name in part)]
        classes = split
    return classes


def support(model, net):
    """Flops and free nets that a net depends on through gates."""
    found = set()
    seen = set()
    stack = [net]
    while stack:
        net = stack.pop()
        if net in seen:
            continue
        seen.add(net)
        index = model.driver.get(net)
        if index is None:
            found.add(net)
            continue
        cell = model.cells[index]
        for pin, source in cell["pins"].items():
            if pin not in model.gates[cell["type"]]:
                stack.append(source)
    return found, seen


def output_net(model, cell):
    return cell["pins"][model.output[cell["name"]][0]]


def probe(model, cell):
    net = output_net(model, cell)
    inverted = model.output[cell["name"]][1]
    return f"~({net} )" if inverted else f"({net} )"


def cone_cells(model, flops):
    """The given flops and the gates that feed their D pins."""
    by_name = {cell["name"]: cell for cell in model.registers}
    keep = set(flops)
    for name in flops:
        _, nets = support(model, by_name[name]["pins"]["D"])
        for net in nets:
            if net in model.driver:
                keep.add(model.cells[model.driver[net]]["name"])
    return [cell for cell in model.cells if cell["name"] in keep]


def cone_module(lines, model, flops, probes):
    """The module with only the given flops, the gates that feed their D pins and the probes.

    Every other flop, macro, submodule and port is cut off, so its nets are free in every step.
    """
    keep = {cell["name"] for cell in cone_cells(model, flops)}
    body = []
    skipping = False
    for line in lines:
        instance = INSTANCE.match(line)
        if instance:
            skipping = instance.group(2) not in keep
        attribute = line.lstrip().startswith("(*")
        if not skipping and not attribute and not line.startswith("endmodule"):
            body.append(line)
        if line.strip().startswith(");"):
            skipping = False
    body += [f"  (* keep *) wire {wire} = {expression};" for wire, expression in probes]
    return "\n".join(body + ["endmodule"]) + "\n", len(keep)


def run_sat(name, text, command, lib_files, log, title):
    """Runs one Yosys sat command on a module. Returns the failure, or None when it is proved."""
    with tempfile.TemporaryDirectory(prefix="reset_copies_") as work:
        work = Path(work)
        (work / "module.v").write_text(text)
        script = []
        for path in lib_files:
            if path.name.startswith("fakeram"):
                continue
            local = work / path.name.removesuffix(".gz")
            local.write_text(read_text(path))
            script.append(f"read_liberty -ignore_miss_func {local}")
        script += ["read_verilog module.v", f"hierarchy -top {name}", "flatten", command]
        (work / "prove.ys").write_text("\n".join(script) + "\n")
        try:
            run = subprocess.run(["yosys", "-q", "-l", "prove.log", "-s", "prove.ys"], cwd=work,
                                 capture_output=True, text=True, timeout=PROOF_TIMEOUT)
            status = f"yosys status {run.returncode}"
        except subprocess.TimeoutExpired:
            status = f"time-out after {PROOF_TIMEOUT} s"
        except FileNotFoundError:
            status = "no yosys"
        proof_log = (work / "prove.log").read_text() if (work / "prove.log").exists() else ""
    log.write(f"=== {name}, {title}\n{proof_log}\n")
    if status != "yosys status 0" or "SUCCESS!" not in proof_log:
        return status
    return None


def prove_module(name, lines, copies, named, lib_files, gates, flops, modules, log):
    """Proves each flop without an RTL name to copy a named reset flop, or failing that to load a
    constant whenever rst_n is low. Returns the errors."""
    cells = parse_module(lines)
    if not any(re.match(r"^\s*input\s+rst_n\s*;", line) for line in lines):
        return [f"RESET module {name} has no rst_n input, so its {len(copies)} unnamed flops "
                "cannot be proved"]
    unknown = sorted({cell["type"] for cell in cells
                      if cell["type"] not in gates and cell["type"] not in flops
                      and cell["type"] not in modules and not cell["type"].startswith("fakeram")})
    model = Model(cells, gates, flops)
    clocks = {cell["pins"].get(flops[cell["type"]]["clock"]) for cell in model.registers}
    if unknown or clocks != {"clk"}:
        return [f"RESET module {name} has cells without a function ({unknown}) or flops on "
                f"clocks other than clk ({sorted(map(str, clocks))}), so its {len(copies)} "
                "unnamed flops cannot be proved"]
    odd = sorted(set(copies) - set(model.output))
    if odd:
        return [f"RESET module {name}: unnamed flops {odd} are of a type we cannot model"]

    # A copy's partner is the named member of its class whose inputs look most like its own
    classes = candidate_classes(model, sorted(copies), sorted(set(named) & set(model.output)))
    by_name = {cell["name"]: cell for cell in model.registers}
    pairs = []
    alone = []
    for copy in sorted(copies):
        group = next((group for group in classes if copy in group), [])
        partners = [other for other in group if other in named]
        if not partners:
            alone.append(copy)
            continue
        inputs, _ = support(model, by_name[copy]["pins"]["D"])

        def likeness(other):
            theirs, _ = support(model, by_name[other]["pins"]["D"])
            mapped = {output_net(model, by_name[other]) if net == output_net(model, by_name[copy])
                      else net for net in inputs}
            return len(mapped & theirs) / max(1, len(mapped | theirs)), other

        pairs.append((copy, max(partners, key=likeness)))

    # One induction over all pairs of the module
    errors = []
    if pairs:
        probes = []
        for index, (copy, original) in enumerate(pairs):
            probes.append((f"copy_{index}", probe(model, by_name[copy])))
            probes.append((f"original_{index}", probe(model, by_name[original])))
        text, kept = cone_module(lines, model, {flop for pair in pairs for flop in pair}, probes)
        proves = " ".join(f"-prove copy_{index} original_{index}" for index in range(len(pairs)))
        failure = run_sat(name, text, "sat -verify -tempinduct -seq 1 -maxsteps 2 -set-at 1 rst_n 0 "
                          + proves, lib_files, log, f"{len(pairs)} copies, {kept} cells")
        for copy, original in pairs:
            result = f"not proved ({failure})" if failure else "proved"
            print(f"RESET copy: {name} {copy} equals {original} from reset on, {result}")
            if failure:
                errors.append(f"RESET module {name}: {copy} is not proved equal to {original}")

    # A flop that copies no named flop passes only with a reset of its own in the logic
    if alone:
        rng = random.Random(2)
        state = {cell["name"]: rng.getrandbits(LANES) for cell in model.registers}
        loaded = model.step(state, 0, rng)
        values = {}
        for flop in alone:
            if loaded[flop] in (0, model.mask):
                values[flop] = 1 if loaded[flop] else 0
            else:
                errors.append(f"RESET module {name}: unnamed flop {flop} copies no named reset "
                              f"flop and takes no constant while rst_n is low")
        if values:
            probes = [(f"reset_{index}", probe(model, by_name[flop]))
                      for index, flop in enumerate(values)]
            text, kept = cone_module(lines, model, set(values), probes)
            proves = " ".join(f"-prove reset_{index} 1'b{value}"
                              for index, value in enumerate(values.values()))
            failure = run_sat(name, text, "sat -verify -seq 2 -set-at 1 rst_n 1'b0 -prove-skip 1 "
                              + proves, lib_files, log,
                              f"{len(values)} flops with a reset of their own, {kept} cells")
            for flop, value in values.items():
                result = f"not proved ({failure})" if failure else "proved"
                print(f"RESET reset: {name} {flop} loads {value} while rst_n is low, {result}")
                if failure:
                    errors.append(f"RESET module {name}: {flop} is not proved to load {value} "
                                  "while rst_n is low")
    return errors
