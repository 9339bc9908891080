import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import tempfile
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import Verilator, VerilatorControlFile, get_results

REPO = Path(__file__).resolve().parents[2]
TOP_FILE_LIST = REPO / "rtl" / "top.f"
SHELL = REPO / "dv" / "top" / "dcf_tb_top.sv"
WAIVERS = REPO / "rtl" / "lint" / "verilator.vlt"
UNIT_SHELLS = REPO / "dv" / "unit"
SHELL_PUBLIC = REPO / "dv" / "top" / "dcf_tb_top.vlt"

# compile jobs per build, so that two geometries building side by side under pytest -n 2 take four
# cores; make test raises it for the top level, whose first tests wait for the builds
BUILD_JOBS = 2
TOP_BUILD_JOBS = int(os.environ.get("DCF_TOP_BUILD_JOBS", BUILD_JOBS))

BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# make test builds with line and cover-property coverage, and every simulation writes its own data
# file under build/coverage for make coverage to merge
COVERAGE_DIR = REPO / "build" / "coverage"
if os.environ.get("DCF_COVERAGE") == "1":
    BUILD_ARGS += ["--coverage-line", "--coverage-user"]


def coverage_plusargs(name):
    """The plusarg that names a simulation's own coverage file, or none when coverage is off."""
    if "--coverage-line" not in BUILD_ARGS:
        return []
    COVERAGE_DIR.mkdir(parents=True, exist_ok=True)
    handle, path = tempfile.mkstemp(prefix=name.replace("/", "_") + "_", suffix=".dat", dir=COVERAGE_DIR)
    os.close(handle)
    return [f"+verilator+coverage+file+{path}"]

# The model is compiled at -O1, in less than half the time of Verilator's default -Os. Code that
# runs only at start-up (constructors, VPI tables, initial blocks) is compiled at -O0, in less than
# half the time of -O1. The model itself at -O0 simulates five times slower.
OPTIMIZATION = ["OPT_FAST=-O1", "OPT_SLOW=-O0", "OPT_GLOBAL=-O1"]

# Every build compiles the same Verilator run-time library, about 30 s of compiler time, which is
# most of a small unit's build. The objects are kept once per Verilator version and settings, and
# a build that finds them copies them in and tells make not to remake them.
RUNTIME_OBJECTS = ["verilated.o", "verilated_vpi.o", "verilated_threads.o", "verilated_dpi.o"]
RUNTIME_CACHE = Path(os.environ.get("DCF_RUNTIME_CACHE", REPO / "build" / "verilator_runtime"))


class Simulator(Verilator):
    # cocotb builds with every signal public, which unit tests need for peeking inside. A top-level
    # build makes public only what the shell's control file names.
    public_all = True

    def _runtime_dir(self):
        version = subprocess.run([self.executable, "--version"], capture_output=True, text=True).stdout
        settings = repr((version, OPTIMIZATION, self.waves, [arg.value for arg in self._build_args]))
        return RUNTIME_CACHE / hashlib.sha1(settings.encode()).hexdigest()[:16]

    def _build_command(self):
        verilate, make = super()._build_command()
        if not self.public_all:
            verilate = [arg for arg in verilate if arg != "--public-flat-rw"] + [str(SHELL_PUBLIC)]
        cached = self._runtime_dir()
        kept = []
        if all((cached / name).exists() for name in RUNTIME_OBJECTS):
            for name in RUNTIME_OBJECTS:
                shutil.copyfile(cached / name, self.build_dir / name)
                kept += ["-o", name]
        return [verilate, make + OPTIMIZATION + kept]

    def build(self, *args, **kwargs):
        super().build(*args, **kwargs)
        cached = self._runtime_dir()
        if cached.exists() or not all((self.build_dir / name).exists() for name in RUNTIME_OBJECTS):
            return

        # copied under a private name and renamed, so that builds running side by side never see
        # a partial set
        RUNTIME_CACHE.mkdir(parents=True, exist_ok=True)
        staging = Path(tempfile.mkdtemp(dir=RUNTIME_CACHE))
        for name in RUNTIME_OBJECTS:
            shutil.copyfile(self.build_dir / name, staging / name)
        try:
            staging.rename(cached)
        except OSError:
            shutil.rmtree(staging, ignore_errors=True)


def list_files(name):
    """The files of rtl/<name>, skipping blank and comment lines."""
    lines = (REPO / "rtl" / name).read_text().splitlines()
    return [REPO / line.strip() for line in lines if line.strip() and not line.strip().startswith("//")]


def top_sources(file_list=TOP_FILE_LIST):
    """The top level's file list, or the package, the common RTL, every unit list and dcf_top in that order."""
    if file_list.exists():
        lists = [file_list]
        head, tail = [], []
    else:
        top = REPO / "rtl" / "dcf_top.sv"
        if not top.exists():
            raise AssertionError("rtl/dcf_top.sv is missing, so the top level cannot be built")
        common = REPO / "rtl" / "common.f"
        lists = [common] + sorted(path for path in (REPO / "rtl").glob("*.f") if path != common)
        head, tail = [REPO / "rtl" / "dcf_pkg.sv"], [top]
    files = []
    for path in lists:
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("//"):
                files.append(REPO / line)
    return head + files + tail


def cocotb_cases(path):
    """The cocotb tests of a test module, in file order, for one pytest case each."""
    text = Path(path).read_text()
    return re.findall(r"@cocotb\.test\([^)]*\)\s*\nasync def (\w+)", text)


def build_top(geometry):
    """Builds dcf_tb_top for one geometry under build/top_v2_<geometry>/, shared by every test file at that geometry."""
    parameters = {
        "NUM_DIES": geometry.dies,
        "NUM_PLANES": geometry.planes,
        "NUM_SBS": geometry.sbs,
        "NUM_WLS": geometry.wls,
        "NUM_LBAS": geometry.lbas,
    }
    files = [VerilatorControlFile(WAIVERS)] if WAIVERS.exists() else []
    files += list(top_sources()) + [SHELL]
    files += sorted((REPO / "dv" / "sva").glob("*.sv"))
    shape = "_".join(str(value) for value in parameters.values())
    build_dir = REPO / "build" / f"top_v2_{shape}"
    build_dir.mkdir(parents=True, exist_ok=True)
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = TOP_BUILD_JOBS
    runner = Simulator()
    runner.public_all = False

    # pytest workers share one build per geometry, so the build is serialized and later ones find it
    # current; builds of different geometries lock different files and run side by side
    with open(build_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=files,
            hdl_toplevel="dcf_tb_top",
            parameters=parameters,
            build_args=BUILD_ARGS,
            build_dir=build_dir,
        )
    return runner, build_dir, parameters


def run_top(test_module, run_name, geometry, testcase=None, seeds=(1,), extra_env=None):
    """Runs test_module on the shared build of its geometry, once for each seed."""
    runner, build_dir, parameters = build_top(geometry)
    failures = []
    for seed in seeds:
        environment = {
            "DCF_GEOMETRY": ",".join(str(value) for value in parameters.values()),
            "DCF_SEED": str(seed),
        }
        environment.update(extra_env or {})
        results = runner.test(
            test_module=test_module,
            hdl_toplevel="dcf_tb_top",
            build_dir=build_dir,
            test_dir=build_dir / run_name / (testcase or "all") / f"seed_{seed}",
            testcase=testcase,
            seed=seed,
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + coverage_plusargs(run_name),
            extra_env=environment,
        )
        num_tests, num_failed = get_results(results)
        if num_tests == 0:
            failures.append(f"no cocotb test ran for {run_name} seed {seed}")
        elif num_failed:
            failures.append(f"{num_failed} of {num_tests} cocotb tests failed for {run_name} seed {seed}")
    assert not failures, "; ".join(failures)


def run_unit(top, test_module, build_name, lists=(), extra=(), parameters=None, seed=1, extra_env=None,
             testcase=None, expected=None):
    """Builds top from the package, the common RTL, the given file lists and extra files (absolute or
    relative to the repository) under build/<build_name>, and runs test_module on it.

    expected is the number of cocotb tests that must run; without it at least one must.
    """
    sources = [VerilatorControlFile(WAIVERS), REPO / "rtl" / "dcf_pkg.sv"]
    for name in ("common.f", *lists):
        sources += list_files(name)
    sources += [REPO / path for path in extra]
    build_dir = REPO / "build" / build_name
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS
    runner = Simulator()
    runner.build(
        sources=sources,
        includes=[UNIT_SHELLS],
        hdl_toplevel=top,
        parameters=parameters or {},
        build_args=BUILD_ARGS,
        build_dir=build_dir,
    )
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=top,
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] + coverage_plusargs(build_name),
        extra_env=extra_env or {},
    )
    num_tests, num_failed = get_results(results)
    if expected is None:
        assert num_tests > 0, f"no cocotb test ran for {build_name}"
    else:
        assert num_tests == expected, f"{num_tests} cocotb tests ran for {build_name}, expected {expected}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed for {build_name}"
