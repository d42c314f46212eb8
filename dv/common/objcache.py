#!/usr/bin/env python3
# =============================================================================
# objcache.py : reuse Verilator runtime objects between model builds
# =============================================================================

import hashlib
import os
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

# Verilator's make rules put $(OBJCACHE) in front of every compile, and the
# runner points OBJCACHE here. Only sources from outside the build folder
# (verilated.cpp, verilated_vpi.cpp, the cocotb main and the like) are kept,
# because every model build compiles them again from the same text.
CACHE = Path(os.environ.get("TDBS_OBJCACHE_DIR", Path(__file__).resolve().parents[2] / "build" / "objcache"))

DEPENDENCY_FLAGS = ("-MMD", "-MD", "-MP")


def split(command):
    """Return (source, output) of a plain `-c -o OUT SRC.cpp` compile, else None."""
    if "-c" not in command or "-o" not in command or "-E" in command:
        return None
    output = command[command.index("-o") + 1]
    sources = [arg for arg in command if arg.endswith((".cpp", ".cc", ".c"))]
    if len(sources) != 1 or not os.path.isabs(sources[0]):
        return None
    if Path(sources[0]).resolve().parent == Path.cwd().resolve():
        return None
    return sources[0], output


def key(command, output):
    """Hash of the compiler, its flags and the preprocessed source."""
    flags = [arg for arg in command if arg not in DEPENDENCY_FLAGS]
    position = flags.index("-o")
    flags = flags[:position] + flags[position + 2:]
    preprocess = [arg for arg in flags if arg != "-c"] + ["-E", "-P"]
    text = subprocess.run(preprocess, check=True, capture_output=True).stdout
    version = subprocess.run([command[0], "-dumpfullversion", "-dumpmachine"], check=True,
                             capture_output=True).stdout
    digest = hashlib.sha256()
    for part in (version, "\0".join(flags).encode(), Path(output).name.encode(), text):
        digest.update(part)
        digest.update(b"\0")
    return digest.hexdigest()


def store(source, target):
    """Copy into the cache under a temporary name, then rename, so readers see whole files."""
    handle, temporary = tempfile.mkstemp(dir=target.parent, prefix=".tmp")
    os.close(handle)
    shutil.copyfile(source, temporary)
    os.replace(temporary, target)


def main(command):
    if not command:
        raise SystemExit("objcache.py: no compiler command")
    parts = split(command)
    if parts is None:
        os.execvp(command[0], command)
    source, output = parts
    dependency = Path(output).with_suffix(".d")

    # Lookup
    try:
        name = key(command, output)
    except (subprocess.CalledProcessError, OSError):
        os.execvp(command[0], command)
    cached = CACHE / f"{name}.o"
    cached_dependency = CACHE / f"{name}.d"
    if cached.exists() and cached_dependency.exists():
        shutil.copyfile(cached, output)
        shutil.copyfile(cached_dependency, dependency)
        return 0

    # Compile and keep
    status = subprocess.run(command).returncode
    if status == 0 and Path(output).exists() and dependency.exists():
        try:
            CACHE.mkdir(parents=True, exist_ok=True)
            store(dependency, cached_dependency)
            store(output, cached)
        except OSError as error:
            print(f"objcache.py: not cached: {error}", file=sys.stderr)
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
