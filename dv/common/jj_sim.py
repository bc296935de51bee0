# =============================================================================
# jj_sim.py
# Verilator build and run helpers for the tests
# =============================================================================

import contextlib
import fcntl
import hashlib
import os
import shutil
import subprocess
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]


def build_root():
    root = Path(os.environ.get("JJ_BUILD", REPO / "build" / "test"))
    root.mkdir(parents=True, exist_ok=True)
    return root


def jobs():
    """Compile jobs of one build, the machine shared among the pytest-xdist workers."""
    if "JJ_BUILD_JOBS" in os.environ:
        return max(1, int(os.environ["JJ_BUILD_JOBS"]))
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    return max(1, min(8, (os.cpu_count() or 1) // workers))


@contextlib.contextmanager
def locked(folder):
    """Hold an exclusive lock on a build folder, so that one process builds it while others wait."""
    folder = Path(folder)
    folder.parent.mkdir(parents=True, exist_ok=True)
    with open(folder.parent / f"{folder.name}.lock", "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


def read_filelist(path):
    """Expand a .f list (with nested -f) into source paths relative to the repository."""
    sources = []
    for line in (REPO / path).read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("#"):
            continue
        if line.startswith("-f "):
            sources.extend(read_filelist(line[3:].strip()))
        else:
            sources.append(line)
    return sources


def _digest(items):
    hasher = hashlib.sha256()
    for item in items:
        hasher.update(str(item).encode())
        path = REPO / str(item)
        if path.is_file():
            hasher.update(path.read_bytes())
    return hasher.hexdigest()[:16]


def build(name, top, sources, params=None, defines=None, extra=None):
    """Build a Verilator binary once per source digest and return its path."""
    params = params or {}
    defines = defines or []
    extra = extra or []
    args = ["--binary", "--assert", "--timing", "-Wno-fatal", "--x-assign", "unique",
            "--x-initial", "unique", "--top-module", top]
    args += [f"-G{key}={value}" for key, value in params.items()]
    args += [f"+define+{item}" for item in defines]
    args += list(extra)
    digest = _digest(list(sources) + args)
    out_dir = build_root() / f"{name}_{digest}"
    binary = out_dir / f"V{top}"
    with locked(out_dir):
        if binary.exists():
            return binary
        if out_dir.exists():
            shutil.rmtree(out_dir)
        command = ["verilator", *args, "-j", str(jobs()), "--build-jobs", str(jobs()),
                   "--Mdir", str(out_dir), *[str(REPO / s) for s in sources]]
        env = dict(os.environ)
        if shutil.which("ccache"):
            env["OBJCACHE"] = "ccache"
        result = subprocess.run(command, cwd=REPO, capture_output=True, text=True, env=env)
        if result.returncode != 0 or not binary.exists():
            raise RuntimeError(f"verilator build of {name} failed\n{result.stdout[-4000:]}\n"
                               f"{result.stderr[-8000:]}")
    return binary


def run(binary, plusargs=None, timeout=600, cwd=None):
    """Run a simulation binary with random initial state; return its output."""
    command = [str(binary), "+verilator+rand+reset+2", "+verilator+seed+1"]
    command += [f"+{arg}" for arg in (plusargs or [])]
    result = subprocess.run(command, cwd=cwd or binary.parent, capture_output=True, text=True,
                            timeout=timeout)
    return result.returncode, result.stdout + result.stderr


def assert_passed(returncode, output, marker="TEST PASSED"):
    """A run passes only with a zero exit, the pass marker and no error lines."""
    failed_lines = [line for line in output.splitlines()
                    if "%Error" in line or "FAILED" in line or "Assertion failed" in line]
    assert returncode == 0, f"exit {returncode}\n{output[-6000:]}"
    assert not failed_lines, "\n".join(failed_lines[:40])
    assert marker in output, f"no '{marker}' line\n{output[-6000:]}"
