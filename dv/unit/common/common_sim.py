from pathlib import Path

from cocotb_tools.runner import VerilatorControlFile, get_results, get_runner

REPO = Path(__file__).resolve().parents[3]
BUILD_ROOT = REPO / "build" / "unit_common"


def file_list(name):
    lines = (REPO / "rtl" / name).read_text().splitlines()
    return [REPO / line.strip() for line in lines if line.strip() and not line.startswith("//")]


def run(top, test_module, build_name, parameters=None, extra_sources=(), testcase=None, seed=1):
    sources = [VerilatorControlFile(REPO / "rtl" / "lint" / "verilator.vlt")]
    sources += file_list("common.f") + [Path(source) for source in extra_sources]
    build_dir = BUILD_ROOT / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel=top,
        parameters=parameters or {},
        build_args=[
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
        ],
        build_dir=build_dir,
    )
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=top,
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
    )

    # a run that collected no test must not pass
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"no cocotb test ran for {build_name}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed for {build_name}"
