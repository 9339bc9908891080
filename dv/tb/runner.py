from pathlib import Path

from cocotb_tools.runner import VerilatorControlFile, get_results, get_runner

REPO = Path(__file__).resolve().parents[2]
TOP_FILE_LIST = REPO / "rtl" / "top.f"
SHELL = REPO / "dv" / "top" / "dcf_tb_top.sv"
WAIVERS = REPO / "rtl" / "lint" / "verilator.vlt"


def top_sources(file_list=TOP_FILE_LIST):
    if not file_list.exists():
        raise AssertionError(f"{file_list.relative_to(REPO)} is missing, so the top level cannot be built")
    lines = file_list.read_text().splitlines()
    return [REPO / line.strip() for line in lines if line.strip() and not line.strip().startswith("//")]


def run_top(test_module, build_name, geometry, testcase=None, seed=1, sources=None, extra_env=None):
    """Builds dcf_tb_top at the given geometry in build/top_<name>/ and runs the cocotb tests of test_module."""
    parameters = {
        "NUM_DIES": geometry.dies,
        "NUM_PLANES": geometry.planes,
        "NUM_SBS": geometry.sbs,
        "NUM_WLS": geometry.wls,
        "NUM_LBAS": geometry.lbas,
    }
    files = [VerilatorControlFile(WAIVERS)] if WAIVERS.exists() else []
    files += list(sources if sources is not None else top_sources()) + [SHELL]
    build_dir = REPO / "build" / f"top_{build_name}"
    runner = get_runner("verilator")
    runner.build(
        sources=files,
        hdl_toplevel="dcf_tb_top",
        parameters=parameters,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"],
        build_dir=build_dir,
    )
    environment = {
        "DCF_GEOMETRY": f"{geometry.dies},{geometry.planes},{geometry.sbs},{geometry.wls},{geometry.lbas}",
        "DCF_SEED": str(seed),
    }
    environment.update(extra_env or {})
    results = runner.test(
        test_module=test_module,
        hdl_toplevel="dcf_tb_top",
        build_dir=build_dir,
        test_dir=build_dir,
        testcase=testcase,
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=environment,
    )
    num_tests, num_failed = get_results(results)
    assert num_tests > 0, f"no cocotb test ran for {build_name}"
    assert num_failed == 0, f"{num_failed} of {num_tests} cocotb tests failed for {build_name}"
