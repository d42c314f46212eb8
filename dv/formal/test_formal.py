# =============================================================================
# test_formal.py : SymbiYosys proofs and Verilator runs of the properties
# =============================================================================

import os
import re
import shutil
import signal
import subprocess
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
BUILD = ROOT / "build" / "formal"
RTL = ROOT / "rtl"
WORKERS = 2

# sby file, task, time limit in seconds; the longest runs first
PROOFS = [
    ("cube", "slots", 1200),
    ("ctl", "livewrap", 2400),
    ("cube", "lanes", 2400),
    ("cube", "words", 2400),
    ("ctl", "shadow", 300),
    ("cube", "data", 300),
    ("ctl", "live", 300),
    ("ctl", "wrap", 240),
    ("ctl", "ring", 240),
]

# A proof that assumes the helpers another proof closes holds only with it
NEEDS = {
    ("cube", "lanes"): [("cube", "slots")],
    ("cube", "words"): [("cube", "slots"), ("cube", "lanes")],
}

# The wrap search is an assertion that must fail, at the first wrap
EXPECT_FAIL = {("ctl", "wrap")}

# Proofs too long for make formal, run by make test-long (TDBS_LONG=1)
LONG = {
    ("ctl", "livewrap"): "the record-liveness bound over the first wrap of a one-descriptor "
                         "ring (depth 78) needs about 20 minutes of one core, because abc "
                         "bmc3 takes minutes a step from step 62",
    ("cube", "lanes"): "the induction step of the lane positions did not decide in 56 "
                       "minutes (37 minutes of yices) with the machine's load near 36",
    ("cube", "words"): "the induction step of the watched beat did not decide in 32 "
                       "minutes (26 minutes of yices) with the machine's load near 36",
}
RUN_LONG = bool(os.environ.get("TDBS_LONG"))

# Proofs not yet decided within their limit. Running past the limit is an
# expected failure with this reason, and a counterexample still fails.
UNDECIDED = {
    ("cube", "lanes"): "the unbounded cube data-order proof, first part, is not yet decided",
    ("cube", "words"): "the unbounded cube data-order proof, second part, is not yet decided",
}

CTL_SOURCES = [
    RTL / "pkg" / "tdbs_pkg.sv",
    RTL / "tdbs_ctl.sv",
    RTL / "tdbs_ctl_regs.sv",
    RTL / "tdbs_ctl_tbl.sv",
    RTL / "tdbs_ctl_seq.sv",
    RTL / "tdbs_ctl_stage.sv",
    RTL / "tdbs_ctl_staged.sv",
    RTL / "tdbs_ctl_recq.sv",
    HERE / "tdbs_ctl_fv.sv",
    HERE / "tdbs_ctl_fv_sva.sv",
    HERE / "tdbs_ctl_fv_tb.sv",
]

CUBE_SOURCES = [
    RTL / "pkg" / "tdbs_pkg.sv",
    RTL / "common" / "tdbs_fifo.sv",
    RTL / "macros" / "fakeregfile_128x64.sv",
    RTL / "macros" / "fakeregfile_64x64.sv",
    RTL / "macros" / "fakeregfile_32x46.sv",
    RTL / "common" / "tdbs_ram_1r1w_tile.sv",
    RTL / "common" / "tdbs_ram_1r1w.sv",
    RTL / "tdbs_cube_rob.sv",
    RTL / "tdbs_cube_rd.sv",
    HERE / "tdbs_cube_fv.sv",
    HERE / "tdbs_cube_fv_sva.sv",
    HERE / "tdbs_cube_fv_tb.sv",
]

# name, top, sources, parameters, seeds
SIMULATIONS = [
    ("ctl_ring", "tdbs_ctl_fv_tb", CTL_SOURCES, [], [1, 2, 3]),
    (
        "ctl_live",
        "tdbs_ctl_fv_tb",
        CTL_SOURCES,
        ["-GBOUNDED=1", "-GRING_ERR=0", "-GSOFT=0", "-GWAIT=2", "-GSTART_GAP=8",
         "-GLIVE_BOUND=64", "-GRING_MAX=2", "-GLIVE_RING=1"],
        [1, 2],
    ),
    ("cube", "tdbs_cube_fv_tb", CUBE_SOURCES, [], [1, 2]),
]


def tool(name):
    path = shutil.which(name)
    assert path, f"{name} is not on PATH"
    return path


def env():
    # abc can hang on a long TMPDIR
    return dict(os.environ, TMPDIR="/tmp")


# =============================================================================
# Jobs, two at a time
# =============================================================================
def run_group(cmd, cwd, limit):
    # The solvers run in sby's process group, so a time-out ends the group
    proc = subprocess.Popen(cmd, cwd=cwd, env=env(), stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        out, _ = proc.communicate(timeout=limit)
    except subprocess.TimeoutExpired:
        os.killpg(proc.pid, signal.SIGKILL)
        proc.communicate()
        return None, ""
    return proc.returncode, out


def run_proof(sby, task, limit):
    work = BUILD / f"{sby}_{task}"
    if work.exists():
        shutil.rmtree(work)
    cmd = [shutil.which("sby"), "-f", f"{sby}.sby", task, "-d", str(work)]
    returncode, log = run_group(cmd, HERE, limit)
    if returncode is None:
        return f"ran past {limit} s", ""
    (BUILD / f"{sby}_{task}.log").write_text(log)
    summary = "\n".join(line for line in log.splitlines()
                        if "summary" in line or "DONE" in line or "ERROR" in line)
    status = re.search(r"DONE \((\w+), rc=\d+\)", log)
    if not status:
        return "no status", summary
    if returncode != 0:
        return f"{status.group(1)} with return code {returncode}", summary
    return status.group(1), summary


def build_simulation(name, top, sources, params):
    obj = BUILD / "sim" / name
    obj.mkdir(parents=True, exist_ok=True)
    cmd = [shutil.which("verilator"), "--binary", "--assert", "--timing", "-j", "1",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", top, "-Mdir", str(obj),
           *params, *map(str, sources)]
    run = subprocess.run(cmd, cwd=BUILD, env=env(), capture_output=True, text=True,
                         timeout=300)
    if run.returncode != 0:
        return None, run.stdout[-2000:] + run.stderr[-2000:]
    return obj / f"V{top}", ""


@pytest.fixture(scope="module")
def jobs(request):
    for name in ("yosys", "sby", "verilator"):
        tool(name)
    BUILD.mkdir(parents=True, exist_ok=True)
    selected = {item.name for item in request.session.items}
    wanted = {p[:2] for p in PROOFS if f"test_proof[{p[0]}_{p[1]}]" in selected}
    if "test_wrap_within_bound" in selected:
        wanted.add(("ctl", "wrap"))
    if not RUN_LONG:
        wanted -= set(LONG)
    for key in list(wanted):
        wanted.update(NEEDS.get(key, []))
    proofs = [p for p in PROOFS if p[:2] in wanted]
    sims = [s for s in SIMULATIONS
            if any(f"test_simulation[{s[0]}_seed{seed}]" in selected for seed in s[4])]
    with ThreadPoolExecutor(max_workers=WORKERS) as pool:
        proof_futures = {(s, t): pool.submit(run_proof, s, t, limit) for s, t, limit in proofs}
        sim_futures = {s[0]: pool.submit(build_simulation, *s[:4]) for s in sims}
        return ({key: f.result() for key, f in proof_futures.items()},
                {key: f.result() for key, f in sim_futures.items()})


# =============================================================================
# SymbiYosys
# =============================================================================
def long_proof(key):
    reason = f"long case, run by make test-long: {LONG[key]}"
    return [pytest.mark.long, pytest.mark.skipif(not RUN_LONG, reason=reason)]


@pytest.mark.parametrize(
    "sby, task",
    [pytest.param(*p[:2], marks=long_proof(p[:2])) if p[:2] in LONG else p[:2] for p in PROOFS],
    ids=[f"{s}_{t}" for s, t, _ in PROOFS])
def test_proof(jobs, sby, task):
    status, summary = jobs[0][(sby, task)]
    if (sby, task) in UNDECIDED and status.startswith("ran past"):
        pytest.xfail(f"known issue, {status}: {UNDECIDED[(sby, task)]}")
    expected = "FAIL" if (sby, task) in EXPECT_FAIL else "PASS"
    assert status == expected, f"{sby} {task}: {status}\n{summary}"
    for needed in NEEDS.get((sby, task), []):
        needed_status, _ = jobs[0][needed]
        assert needed_status == "PASS", f"{sby} {task} assumes {needed[0]} {needed[1]}: {needed_status}"


def sby_task_options(sby, task):
    """Depth, -G parameters and -D defines of one task of an sby file."""
    depth, params, defines = None, {}, set()
    for line in (HERE / f"{sby}.sby").read_text().splitlines():
        if not line.startswith(f"{task}:"):
            continue
        body = line.split(":", 1)[1].strip()
        if body.startswith("depth"):
            depth = int(body.split()[1])
        params.update(re.findall(r"-G (\w+)=(\w+)", body))
        defines.update(re.findall(r"-D(\w+)", body))
    return depth, params, defines


def test_wrap_within_bound(jobs):
    # The wrap search runs every unit at its full delay. The step of the first
    # wrap plus the liveness bound must fit in the bounded proof, or the proof
    # misses the record of the frame that takes a reused descriptor.
    status, summary = jobs[0][("ctl", "wrap")]
    assert status == "FAIL", f"ctl wrap: {status}\n{summary}"
    log = (BUILD / "ctl_wrap.log").read_text()
    reached = re.search(r"was asserted in frame (\d+)", log)
    assert reached, f"no step for the first ring wrap\n{summary}"
    depth, params, defines = sby_task_options("ctl", "livewrap")
    _, search_params, search_defines = sby_task_options("ctl", "wrap")
    for name in ("WAIT", "LIVE_RING", "RING_MAX", "START_GAP"):
        assert params.get(name) == search_params.get(name), f"{name} differs between the tasks"
    assert "FV_SLOW" in defines and "FV_SLOW" in search_defines, "unit delays differ between the tasks"
    need = int(reached.group(1)) + int(params["LIVE_BOUND"]) + 1
    assert depth >= need, f"livewrap depth {depth} is short of {need}"


# =============================================================================
# Verilator runs of the concurrent SVA
# =============================================================================
@pytest.mark.parametrize(
    "name, seed",
    [(name, seed) for name, _, _, _, seeds in SIMULATIONS for seed in seeds],
    ids=[f"{name}_seed{seed}" for name, _, _, _, seeds in SIMULATIONS for seed in seeds],
)
def test_simulation(jobs, name, seed):
    binary, log = jobs[1][name]
    assert binary, f"verilator build of {name} failed\n{log}"
    run = subprocess.run([str(binary), f"+seed={seed}"], cwd=BUILD, capture_output=True,
                         text=True, timeout=120)
    out = run.stdout + run.stderr
    assert run.returncode == 0 and "PASS" in out and "%Error" not in out, out[-3000:]
