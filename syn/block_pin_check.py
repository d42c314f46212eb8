#!/usr/bin/env python3
# =============================================================================
# block_pin_check.py : unit inputs that block pins drive with no flop between
# =============================================================================
"""Compare the block-pin list of syn/block_pins.tcl with the elaborated top.

Usage: block_pin_check.py YOSYS FILELIST PIN_LIST WORK_DIR

Yosys elaborates and flattens tdbs_top and selects the forward cone of every
block input but the clock, stopping at flops and memory writes. A read of an
array is combinational here (its output flop, where it has one, is a flop of
its own at this point), and a black-box macro is passed through, so the cone
can only grow. A unit input inside the cone is launched from a block pin
with no flop between and must be in the list; a listed input outside the cone
must not. The reset pin is listed for every design by the list's procedure,
so it is left out of both sides. A port below a unit is reported too when the
unit is not in the list, since such a unit would be laid out by sub-unit.
Exits non-zero on any difference, an unparsed line or a failing tool.
"""

import json
import re
import subprocess
import sys
from pathlib import Path

TOP = "tdbs_top"
RESET = "i_rst_n"
CONE_LINE = re.compile(rf"^{TOP}/(u_\w+)((?:\.[\w\[\]]+)*)\.(i_\w+)$")

YOSYS_SCRIPT = """\
read_slang --keep-hierarchy -f {filelist} --top {top}
hierarchy -check -top {top}
select {top}
write_json -selected {units_json}
select -clear
proc
flatten
opt_clean
tee -q -o {cone} select -list i:* i:i_clk %d %co*:-$dff,$memwr_v2 w:u_*.i_* %i
"""

TCL_SCRIPT = """\
source {pins}
dict for {{design ports}} $::block_pin_inputs {{
  puts "$design [join $ports]"
}}
"""


def fail(message):
    sys.exit(f"block_pin_check: {message}")


def run(command, log):
    with open(log, "w") as out:
        status = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT).returncode
    if status:
        fail(f"{command[0]} exited with {status}, see {log}")


def unit_types(units_json):
    """Instance name to module name of every unit the top places."""
    modules = json.loads(units_json.read_text())["modules"]
    if TOP not in modules:
        fail(f"{units_json} has no module {TOP}")
    # slang names a module it elaborates after its instance: tdbs_ctl$tdbs_top.u_ctl
    return {name: cell["type"].split("$")[0] for name, cell in modules[TOP]["cells"].items()
            if not cell["type"].startswith("$")}


def listed_ports(pins, work):
    """The list of block_pins.tcl, read by Tcl itself."""
    script = work / "block_pins_list.tcl"
    script.write_text(TCL_SCRIPT.format(pins=pins))
    out = subprocess.run(["tclsh", str(script)], capture_output=True, text=True)
    if out.returncode:
        fail(f"tclsh could not read {pins}: {out.stderr.strip()}")
    listed = {}
    for line in out.stdout.splitlines():
        design, *ports = line.split()
        listed[design] = set(ports)
    return listed


def cone_ports(cone, types):
    """Unit inputs in the cone, and the ports below units."""
    found = {}
    below = set()
    for line in cone.read_text().splitlines():
        if not line.strip():
            continue
        match = CONE_LINE.match(line.strip())
        if not match:
            fail(f"cannot parse cone line: {line}")
        instance, path, port = match.groups()
        if instance not in types:
            fail(f"cone line names no unit instance: {line}")
        if port == RESET:
            continue
        if path:
            below.add((types[instance], f"{instance}{path}.{port}"))
        else:
            found.setdefault(types[instance], set()).add(port)
    return found, below


def main():
    if len(sys.argv) != 5:
        fail(__doc__.strip().splitlines()[2])
    yosys, filelist, pins, work = sys.argv[1:]
    work = Path(work)
    work.mkdir(parents=True, exist_ok=True)
    units_json = work / "units.json"
    cone = work / "block_pin_cone.txt"
    for stale in (units_json, cone):
        stale.unlink(missing_ok=True)

    script = work / "block_pin_cone.ys"
    script.write_text(YOSYS_SCRIPT.format(filelist=filelist, top=TOP, units_json=units_json,
                                          cone=cone))
    run([yosys, "-q", "-s", str(script)], work / "block_pin_cone.log")
    for output in (units_json, cone):
        if not output.is_file():
            fail(f"yosys wrote no {output}")

    types = unit_types(units_json)
    found, below = cone_ports(cone, types)
    listed = listed_ports(pins, work)

    errors = []
    for design in sorted(set(listed) - set(types.values())):
        errors.append(f"{design} is listed but is no unit of {TOP}")
    for design in sorted(set(types.values())):
        have = listed.get(design, set())
        want = found.get(design, set())
        for port in sorted(want - have):
            errors.append(f"{design}.{port} is driven from a block pin with no flop between "
                          f"but is not listed")
        for port in sorted(have - want):
            errors.append(f"{design}.{port} is listed but no block pin reaches it before a flop")
        print(f"{design:12} {' '.join(sorted(want)) if want else '-'}")
    for design, name in sorted(below):
        if design not in listed:
            errors.append(f"{name} below {design} is reached from a block pin, and {design} "
                          f"has no entry to lay it out whole")

    for error in errors:
        print(f"block_pin_check: {error}", file=sys.stderr)
    if errors:
        sys.exit(1)
    print(f"block_pin_check: the list agrees with {TOP} ({sum(map(len, found.values()))} "
          f"unit inputs besides {RESET})")


if __name__ == "__main__":
    main()
