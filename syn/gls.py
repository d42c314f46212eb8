#!/usr/bin/env python3
# =============================================================================
# gls.py : unit test on a gate netlist against RTL
# =============================================================================
"""Run a unit's own cocotb test on its netlist in Icarus and on its RTL.

Usage: gls.py DESIGN NETLIST (GLS_TESTCASE=a,b for some cases only)
The gate run starts from X with the ASAP7 cell models and the project's
macro models. A sub-unit design runs in its unit's bench, the rest of which
Yosys writes out as Verilog with the design's instances bound to the netlist
and its registers and memories at random start values. Each case runs as its
own simulation with a wall-clock limit (GLS_CASE_TIMEOUT seconds), and its
log is run.log in the case's folder. It fails unless every test case of the
RTL run also ran on the netlist within the limit and both passed.
"""

import fcntl
import json
import os
import random
import re
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
import zlib
from concurrent.futures import ThreadPoolExecutor
from dataclasses import dataclass
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
sys.path.insert(0, str(ROOT))

from cocotb_tools.runner import get_runner  # noqa: E402

CELL_MODELS = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow")) / "platforms" / "asap7" / "verilog" / "stdcell"
GLS_BUILD = ROOT / "build" / "gls"
JOBS = int(os.environ.get("GLS_JOBS", "2"))
CASE_LIMIT = float(os.environ.get("GLS_CASE_TIMEOUT", "7200"))


@dataclass
class Bench:
    toplevel: str
    test_module: str
    sources: tuple
    seed: int
    rtl_test: str
    rtl_results: str


# =============================================================================
# Unit benches
# =============================================================================
def runner_seed(name):
    """Seed that dv.common.runner.run gives a build of this name."""
    return zlib.crc32(name.encode()) & 0x7FFFFFFF or 1


BENCHES = {
    "tdbs_ingest": Bench(toplevel="tb_ingest",
                         test_module="dv.units.ingest.test_ingest",
                         sources=("dv/units/ingest/tb_ingest.sv",),
                         seed=7411,
                         rtl_test="dv/units/ingest/test_ingest.py::test_ingest",
                         rtl_results="build/acq/ingest/results.xml"),
    "tdbs_cube":   Bench(toplevel="tb_cube",
                         test_module="dv.units.cube.test_cube",
                         sources=("dv/units/cube/tb_cube.sv",),
                         seed=20261,
                         rtl_test="dv/units/cube/test_cube.py::test_cube",
                         rtl_results="build/cube/results.xml"),
    "tdbs_grid":   Bench(toplevel="tb_grid",
                         test_module="dv.units.grid.test_grid",
                         sources=("dv/units/grid/tb_grid.sv",),
                         seed=runner_seed("grid_unit"),
                         rtl_test="dv/units/grid/test_grid.py::test_grid",
                         rtl_results="build/sim/grid_unit/results.xml"),
    "tdbs_cfar":   Bench(toplevel="tb_cfar",
                         test_module="dv.units.cfar.test_cfar",
                         sources=("dv/units/cfar/tb_cfar.sv",),
                         seed=7412,
                         rtl_test="dv/units/cfar/test_cfar.py::test_cfar",
                         rtl_results="build/cfar/sim/results.xml"),
    "tdbs_dma":    Bench(toplevel="tdbs_dma",
                         test_module="dv.units.dma.test_dma",
                         sources=(),
                         seed=runner_seed("tdbs_dma_unit"),
                         rtl_test="dv/units/dma/test_dma.py::test_dma",
                         rtl_results="build/sim/tdbs_dma_unit/results.xml"),
    "tdbs_ctl":    Bench(toplevel="tdbs_ctl",
                         test_module="dv.units.ctl.test_ctl",
                         sources=(),
                         seed=runner_seed("tdbs_ctl"),
                         rtl_test="dv/units/ctl/test_ctl.py::test_ctl",
                         rtl_results="build/sim/tdbs_ctl/results.xml"),
    "tdbs_rfft":   Bench(toplevel="tb_rfft",
                         test_module="dv.units.rfft.test_rfft",
                         sources=("dv/units/rfft/tb_rfft.sv",),
                         seed=7301,
                         rtl_test="dv/units/rfft/test_rfft.py::test_rfft",
                         rtl_results="build/acq/rfft/results.xml"),
    "tdbs_dfft":   Bench(toplevel="tb_p1",
                         test_module="dv.units.p1.test_p1",
                         sources=("dv/units/p1/tb_p1.sv",),
                         seed=7411,
                         rtl_test="dv/units/p1/test_p1.py::test_p1",
                         rtl_results="build/p1/sim/results.xml"),
    "tdbs_dbf":    Bench(toplevel="tb_dbf",
                         test_module="dv.units.dbf.test_dbf",
                         sources=("dv/units/dbf/tb_dbf.sv",),
                         seed=20262,
                         rtl_test="dv/units/dbf/test_dbf.py::test_dbf",
                         rtl_results="build/dbf/results.xml"),
    "tdbs_itfm":   Bench(toplevel="tb_itfm",
                         test_module="dv.units.itfm.test_itfm",
                         sources=("dv/units/itfm/tb_itfm.sv",),
                         seed=7521,
                         rtl_test="dv/units/itfm/test_itfm.py::test_itfm",
                         rtl_results="build/acq/itfm/results.xml"),
    "tdbs_ego":    Bench(toplevel="tb_ego",
                         test_module="dv.units.ego.test_ego",
                         sources=("dv/units/ego/tb_ego.sv",),
                         seed=runner_seed("ego_unit"),
                         rtl_test="dv/units/ego/test_ego.py::test_ego",
                         rtl_results="build/sim/ego_unit/results.xml"),
    "tdbs_dbsm":   Bench(toplevel="tb_dbsm",
                         test_module="dv.units.dbsm.test_dbsm",
                         sources=("dv/units/dbsm/tb_dbsm.sv",),
                         seed=runner_seed("dbsm_unit"),
                         rtl_test="dv/units/dbsm/test_dbsm.py::test_dbsm",
                         rtl_results="build/sim/dbsm_unit/results.xml"),
}


# Flops of a design that start at a random value held through reset instead of
# at X. The two delay words of range FFT stage 7 are not written before its
# first block, and its netlist forms the saturation bits of the first word that
# block writes from (a | b) and ~(a | b) of their difference, which the cell
# models leave X although the word takes the input's count.
HELD_FLOPS = {
    "tdbs_rfft_stage_7": r"^\\g_flops\.delay_r\[",
}


def fail(message):
    sys.exit(f"gls: {message}")


# =============================================================================
# Sub-unit designs
# =============================================================================
def subunit(design):
    """Unit, module and layout parameters of a sub-unit design, or None."""
    module = design if (ROOT / "rtl" / f"{design}.sv").is_file() else re.sub(r"_\d+$", "", design)
    unit = "_".join(module.split("_")[:2])
    if module == unit or unit not in BENCHES or not (ROOT / "rtl" / f"{module}.sv").is_file():
        return None
    config = (ROOT / "syn" / "config.mk").read_text()
    found = re.search(rf"^TOP_PARAMS\.{re.escape(design)}\s*=(.*)$", config, re.M)
    staged = re.search(r"^STAGED_MODULES\s*=(.*)$", config, re.M).group(1).split()
    if module in staged and not found:
        fail(f"{module} is laid out by stage, name one as {module}_<index>")
    words = found.group(1).split() if found else []
    return unit, module, dict(zip(words[::2], words[1::2]))


def yosys(script, log):
    script_file = log.with_suffix(".ys")
    script_file.write_text(script)
    if subprocess.run(["yosys", "-q", "-l", str(log), "-s", str(script_file)], cwd=ROOT,
                      stdout=subprocess.DEVNULL).returncode:
        fail(f"yosys failed, see {log}")


def number(text):
    """Value of an integer literal of slang's AST, or None."""
    found = re.fullmatch(r"(?:\d*'s?([dhbo]))?(-?[0-9a-fA-F_]+)", str(text))
    if not found:
        return None
    return int(found.group(2), {"h": 16, "b": 2, "o": 8}.get(found.group(1), 10))


def instance_paths(bench, module, params, build_dir):
    """Hierarchical names of the instances of module at the layout parameters."""
    ast = build_dir / "ast.json"
    subprocess.run(["slang", "-q", "-D", "SYNTHESIS", "-f", "rtl/tdbs.f", *bench.sources,
                    "--top", bench.toplevel, "--disable-instance-caching", "--ast-json", str(ast)],
                   cwd=ROOT, check=True)
    found = []

    def walk(node, path):
        if isinstance(node, list):
            for item in node:
                walk(item, path)
            return
        if not isinstance(node, dict) or node.get("isUninstantiated"):
            return
        kind, name = node.get("kind"), node.get("name")
        if kind == "Instance":
            path = path + [name]
            node = node["body"]
            values = {m["name"]: m.get("value") for m in node.get("members", ())
                      if m.get("kind") == "Parameter"}
            if node["name"] == module:
                if all(number(values.get(k)) == int(v) for k, v in params.items()):
                    found.append(".".join(path))
                return
        elif kind == "GenerateBlockArray":
            path = path + [name]
        elif node.get("branchKind") == "LoopIteration":
            index = next(m["value"] for m in node["members"] if m.get("kind") == "Parameter")
            path = path[:-1] + [f"{path[-1]}[{number(index)}]"]
        elif kind == "GenerateBlock" and name:
            path = path + [name]
        for value in node.values():
            if isinstance(value, (dict, list)):
                walk(value, path)

    walk(json.loads(ast.read_text()), [])
    return found


def write_unit(bench, module, design, params, build_dir):
    """The unit's bench in Verilog, with the design's instances of module left to the netlist."""
    paths = instance_paths(bench, module, params, build_dir)
    if not paths:
        fail(f"no instance of {module} with {params} under {bench.toplevel}")
    print(f"gls: {design} bound to {', '.join(paths)}")

    # Yosys names a module elaborated for one instance after its path, and its
    # selection patterns read brackets as character classes
    types = [re.sub(r"[][]", "?", f"t:{module}${path}") for path in paths]
    retype = "".join(f"select -assert-min 1 {t}\nchtype -set {design} {t}\n" for t in types)
    unit_file = build_dir / "unit.v"

    # Yosys fills the branches that a later mux never selects with x. With a
    # select that is X in Icarus, such as a datapath word from the netlist that
    # does not yet hold a sample, the x reaches counts that the RTL gates off,
    # so these constants are written as 0. The macro models keep their x.
    yosys(f"read_slang -f rtl/tdbs.f {' '.join(bench.sources)} --top {bench.toplevel} "
          f"--keep-hierarchy --ignore-assertions\n{retype}hierarchy -top {bench.toplevel}\n"
          f"bwmuxmap\nsetundef -zero fakeram* fakeregfile* %u %n\n"
          f"write_verilog -noattr {unit_file}\n", build_dir / "unit.log")
    text, count = random_start(unit_file.read_text(), zlib.crc32(design.encode()))
    unit_file.write_text(text)
    print(f"gls: {count} registers and memories of the rest of the unit start at random values")
    return unit_file


REG = re.compile(r"^(\s*)reg (?:\[(\d+):(\d+)\] )?(\\\S+ |[A-Za-z_][\w$]*)"
                 r"(?: \[(\d+):(\d+)\])?;$", re.M)


def random_start(text, seed):
    """Unit Verilog with its registers and memories starting at random values.

    In silicon a register that reset does not write, or a RAM word not yet
    written, powers up at some value, never at X. The RTL run starts them at
    random values too, so the rest of the unit must not feed X into the netlist
    where the RTL did not. Every reg of the Yosys output is a flop or a memory.
    The netlist under test still starts from X.
    """
    rng = random.Random(seed)
    count = 0

    def swap(match):
        nonlocal count
        indent, msb, lsb, name, top, bottom = match.groups()
        width = abs(int(msb) - int(lsb)) + 1 if msb else 1
        count += 1
        if top is None:
            return f"{match.group(0)[:-1]} = {width}'h{rng.getrandbits(width):x};"
        words = -(-width // 32)
        value = ", ".join(["$random(seed)"] * words)
        low, high = sorted((int(top), int(bottom)))
        return (f"{match.group(0)}\n"
                f"{indent}initial begin : gls_random_{count}\n"
                f"{indent}  integer index;\n"
                f"{indent}  integer seed;\n"
                f"{indent}  seed = {rng.getrandbits(31)};\n"
                f"{indent}  for (index = {low}; index <= {high}; index = index + 1)\n"
                f"{indent}    {name}[index] = {{{value}}};\n"
                f"{indent}end")

    left = [line for line in text.splitlines()
            if re.match(r"\s*reg\b", line) and not REG.fullmatch(line)]
    if left:
        fail(f"unparsed register declaration: {left[0].strip()}")
    unclocked = re.search(r"^\s*always\b(?!\s*@\((?:pos|neg)edge\b).*$", text, re.M)
    if unclocked:
        fail(f"register outside a clocked block: {unclocked.group(0).strip()}")
    return REG.sub(swap, text), count


def bind_netlist(netlist, module, design, build_dir):
    """The netlist with its top renamed to the design and its other modules prefixed."""
    text = netlist.read_text()
    names = re.findall(r"^module\s+(\S+?)\s*\(", text, re.M)
    if module not in names:
        fail(f"no module {module} in {netlist}")
    for name in names:
        escape = "\\" if name.startswith("\\") else ""
        new = design if name == module else f"{escape}{design}__{name.lstrip(chr(92))}"
        text = re.sub(rf"^(\s*(?:module\s+)?){re.escape(name)}(?=[\s(])",
                      lambda m: m.group(1) + new, text, flags=re.M)
    if design in HELD_FLOPS:
        text = hold_flops(text, HELD_FLOPS[design])
    bound = build_dir / f"{design}.v"
    bound.write_text(text)
    return bound


def hold_flops(text, pattern):
    """Named flops to the held stand-ins of gls_held_dff.v, on the design's reset."""
    def swap(match):
        cell, name, body = match.groups()
        if not re.search(pattern, name):
            return match.group(0)
        held = "gls_held_dffn" if re.search(r"\.QN\(", body) else "gls_held_dff"
        return f"{held} {name} (\n    .RST_N(i_rst_n),{body}"

    text = re.sub(r"\b(DFFH\w*_ASAP7_75t_R)\s+(\S+)\s*\(((?:[^;])*?\);)", swap, text)
    held = len(re.findall(r"^\s*gls_held_dffn?\s", text, re.M))
    if not held:
        fail(f"no flop matches {pattern}")
    print(f"gls: {held} flops start at a random value and hold it in reset")
    return text


def read_results(path):
    """Outcome of every test case in a cocotb results file."""
    if not path.is_file():
        fail(f"missing results {path}")
    outcomes = {}
    for case in ElementTree.parse(path).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        outcomes[case.get("name")] = "skip" if skipped else "fail" if failed else "pass"
    if not outcomes:
        fail(f"no test case in {path}")
    return outcomes


# =============================================================================
# Runs
# =============================================================================
def run_rtl(bench, selected):
    results = ROOT / bench.rtl_results
    # the filter in the environment takes precedence over a bench's own case list
    env = dict(os.environ)
    if selected:
        names = selected.split(",")
        env["COCOTB_TEST_FILTER"] = "|".join(rf"\.{re.escape(name)}$" for name in names)

    # runs for two designs of one unit share the bench's results file
    GLS_BUILD.mkdir(parents=True, exist_ok=True)
    with open(GLS_BUILD / f"{bench.toplevel}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        results.unlink(missing_ok=True)
        subprocess.run([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                        bench.rtl_test], cwd=ROOT, env=env, check=False)
        return read_results(results)


def run_gate(design, bench, netlist, cases, sub, times):
    build_dir = GLS_BUILD / design / netlist.stem
    build_dir.mkdir(parents=True, exist_ok=True)

    cells = sorted(CELL_MODELS.glob("*RVT*.v")) + [CELL_MODELS / "empty.v"]
    package = [line for line in (ROOT / "rtl" / "tdbs.f").read_text().split()
               if line.startswith(("rtl/pkg/", "rtl/macros/")) or line.endswith("_pkg.sv")]
    if sub:
        _, module, params = sub
        design_files = [ROOT / "syn" / "gls_held_dff.v",
                        bind_netlist(netlist, module, design, build_dir),
                        write_unit(bench, module, design, params, build_dir)]
    else:
        design_files = [netlist] + [ROOT / f for f in bench.sources]
    sources = [ROOT / f for f in package] + cells + design_files
    for source in sources:
        if not Path(source).is_file():
            fail(f"missing source {source}")

    get_runner("icarus").build(sources=[str(s) for s in sources], hdl_toplevel=bench.toplevel,
                               build_dir=build_dir, timescale=("1ns", "1ps"), always=True)

    # A gate-level case takes many minutes in Icarus, so the cases run as
    # separate simulations of the one build
    def run_case(case):
        results = build_dir / case / "results.xml"
        results.unlink(missing_ok=True)
        (build_dir / case).mkdir(exist_ok=True)
        start = time.monotonic()
        with open(build_dir / case / "run.log", "w") as log:
            # own session, so that a time-out ends the simulator with it
            child = subprocess.Popen([sys.executable, __file__, "--case", bench.toplevel,
                                      bench.test_module, str(bench.seed), str(build_dir), case],
                                     cwd=ROOT, stdout=log, stderr=subprocess.STDOUT,
                                     start_new_session=True)
            try:
                child.wait(timeout=CASE_LIMIT)
            except subprocess.TimeoutExpired:
                os.killpg(child.pid, signal.SIGKILL)
                child.wait()
                return {case: "time-out"}
            finally:
                times[case] = time.monotonic() - start
        if not results.is_file():
            print(f"gls: {case} left no results, see {log.name}")
            return {case: "crash"}
        return read_results(results)

    outcomes = {}
    with ThreadPoolExecutor(max_workers=JOBS) as pool:
        for found in pool.map(run_case, sorted(cases)):
            outcomes.update(found)
    return outcomes


# =============================================================================
# Comparison
# =============================================================================
def run_one_case(toplevel, test_module, seed, build_dir, case):
    """One case on a gate build, the child process of run_gate."""
    build_dir = Path(build_dir)
    get_runner("icarus").test(hdl_toplevel=toplevel, hdl_toplevel_lang="verilog",
                              test_module=test_module, test_filter=rf"\.{re.escape(case)}$",
                              build_dir=build_dir, test_dir=build_dir / case, seed=int(seed),
                              results_xml=str(build_dir / case / "results.xml"))


def main():
    if len(sys.argv) == 7 and sys.argv[1] == "--case":
        run_one_case(*sys.argv[2:])
        return
    if len(sys.argv) != 3:
        fail("usage: gls.py DESIGN NETLIST")
    design, netlist = sys.argv[1], Path(sys.argv[2]).resolve()
    sub = subunit(design)
    if design not in BENCHES and not sub:
        fail(f"no unit bench for {design}, known: {', '.join(sorted(BENCHES))} and their sub-units")
    if not netlist.is_file():
        fail(f"missing netlist {netlist}")
    bench = BENCHES[sub[0] if sub else design]

    selected = os.environ.get("GLS_TESTCASE")
    rtl = run_rtl(bench, selected)
    if selected:
        names = selected.split(",")
        missing = [name for name in names if name not in rtl]
        if missing:
            fail(f"no such test case: {', '.join(missing)}")
        rtl = {name: rtl[name] for name in names}
    times = {}
    gate = run_gate(design, bench, netlist, rtl, sub, times)

    width = max(len(name) for name in rtl | gate)
    print(f"\n{design} on {netlist.name}, {CASE_LIMIT:.0f} s limit a case")
    print(f"{'Test':<{width}}  {'RTL':<5} {'Gate':<8} {'Gate time (s)':>13}")
    for name in sorted(rtl | gate):
        took = f"{times[name]:.0f}" if name in times else "-"
        print(f"{name:<{width}}  {rtl.get(name, '-'):<5} {gate.get(name, '-'):<8} {took:>13}")

    cases = set(rtl) | set(gate)
    passed = [name for name in cases if rtl.get(name) == "pass" and gate.get(name) == "pass"]
    print(f"{len(passed)} of {len(cases)} test cases pass on both")
    if len(passed) != len(cases):
        sys.exit(1)


if __name__ == "__main__":
    main()
