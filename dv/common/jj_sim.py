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
import time
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]


def build_root():
    root = Path(os.environ.get("JJ_BUILD", REPO / "build" / "test"))
    root.mkdir(parents=True, exist_ok=True)
    return root


def cores():
    """Cores this process may run on, which is what nproc reports."""
    try:
        return len(os.sched_getaffinity(0))
    except AttributeError:
        return os.cpu_count() or 1


def jobs():
    """Compile jobs of one build, the machine shared among the pytest-xdist workers."""
    if "JJ_BUILD_JOBS" in os.environ:
        return max(1, int(os.environ["JJ_BUILD_JOBS"]))
    workers = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1"))
    return max(1, min(8, cores() // workers))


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


def expand_filelist(path):
    """Every line of a .f list, nested lists included, with the list files themselves."""
    path = Path(path)
    items = [path]
    for raw in path.read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if line.startswith("-f "):
            items.extend(expand_filelist(REPO / line[3:].strip()))
        elif line and not line.startswith("#"):
            items.append(line)
    return items


def relative(path):
    """A path inside the repository as seen from its root, so that a copy of the repository
    verilates to the same C++ and hits the compiler cache."""
    path = Path(path)
    if path.is_absolute():
        try:
            return str(path.relative_to(REPO))
        except ValueError:
            return str(path)
    return str(path)


def _digest(items):
    hasher = hashlib.sha256()
    for item in items:
        hasher.update(str(item).encode())
        path = REPO / str(item)
        if path.is_file():
            hasher.update(path.read_bytes())
    return hasher.hexdigest()[:16]


def compiler_cache(env):
    """ccache through Verilator's OBJCACHE, its store under build/ unless CCACHE_DIR is set."""
    if shutil.which("ccache"):
        env["OBJCACHE"] = "ccache"
        env.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))
    return env


# generated C++ files above this size are compiled at the large-file level
LARGE_FILE = 8 << 20


def _make_overrides(out_dir, top, level):
    """A makefile that compiles every large generated file at the given level."""
    lines = [f"include V{top}.mk"]
    for source in sorted(out_dir.glob(f"V{top}*.cpp")):
        if source.stat().st_size > LARGE_FILE:
            # the precompiled header holds the OPT_FAST level, so the plain header is read instead
            lines.append(f"{source.stem}.o: private override OPT_FAST := {level}")
            lines.append(f"{source.stem}.o: private override VK_PCH_I_FAST := $(CFG_CXXFLAGS_PCH_I) $(VK_PCH_H)")
    path = out_dir / "jj_large_files.mk"
    path.write_text("\n".join(lines) + "\n")
    return path


# What a finished Verilator build no longer needs: the generated C++ and its objects.
# A top-level build leaves about 300 MB of them; the compiler cache keeps the objects.
_INTERMEDIATE = (".o", ".a", ".cpp", ".h", ".d", ".gch", ".pch")


def prune(out_dir, binary):
    """Delete the intermediate files of a finished build, keeping the binary and the makefiles."""
    for path in out_dir.iterdir():
        if path != binary and path.is_file() and path.name.endswith(_INTERMEDIATE):
            path.unlink()


def build(name, top, sources, params=None, defines=None, extra=None, filelists=None, large_files=None,
          build_jobs=None):
    """Build a Verilator binary once per source digest and return its path.

    With large_files set (for example "-O0"), every generated C++ file above LARGE_FILE bytes is
    compiled at that level instead of OPT_FAST. build_jobs overrides the share of the machine."""
    params = params or {}
    defines = defines or []
    extra = list(extra or [])
    sources = [relative(source) for source in sources]
    lists = [relative(item) for item in (filelists or [])]
    args = ["--binary", "--assert", "--timing", "-Wno-fatal", "--x-assign", "unique",
            "--x-initial", "unique", "--top-module", top]
    args += [f"-G{key}={value}" for key, value in params.items()]
    args += [f"+define+{item}" for item in defines]
    args += extra
    listed = [relative(item) for path in lists for item in expand_filelist(REPO / path)]
    digest = _digest(sources + listed + args + [f"large_files={large_files}"])
    out_dir = build_root() / f"{name}_{digest}"
    binary = out_dir / f"V{top}"
    with locked(out_dir):
        if binary.exists():
            return binary
        if out_dir.exists():
            shutil.rmtree(out_dir)
        count = build_jobs or jobs()
        # Verilator concatenates the generated files into as many groups as it has build jobs,
        # so a single job would compile the whole model as one file.
        command = ["verilator", *args, "-j", str(count), "--build-jobs", str(count),
                   "--output-groups", str(max(4 * count, 8)), "--Mdir", str(out_dir)]
        make_flags = []
        if large_files:
            # Verilate only, then run make with the overrides. With one output group every file
            # is concatenated into one, so at least two keep the large files apart.
            command[command.index("--binary")] = "--main"
            command[command.index("--output-groups") + 1] = str(max(2, count))
            command[1:1] = ["--exe"]
            while "-MAKEFLAGS" in command:
                index = command.index("-MAKEFLAGS")
                make_flags += command[index + 1].split()
                del command[index:index + 2]
        for path in lists:
            command += ["-f", path]
        command += sources
        env = compiler_cache(dict(os.environ))
        start = time.monotonic()
        result = subprocess.run(command, cwd=REPO, capture_output=True, text=True, env=env)
        log = result.stdout + result.stderr
        if result.returncode == 0 and large_files:
            overrides = _make_overrides(out_dir, top, large_files)
            result = subprocess.run(["make", "-C", str(out_dir), "-f", overrides.name, "-j", str(count),
                                     *make_flags], capture_output=True, text=True, env=env)
            log += result.stdout + result.stderr
        (out_dir.parent / f"{out_dir.name}.log").write_text(log)
        if result.returncode != 0 or not binary.exists():
            raise RuntimeError(f"verilator build of {name} failed\n{log[-12000:]}")
        prune(out_dir, binary)
        with open(build_root() / "build_times.txt", "a") as handle:
            handle.write(f"{out_dir.name} {time.monotonic() - start:.1f}\n")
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
