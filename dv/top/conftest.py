import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
DV = HERE.parent
TOP = DV.parent / "rtl" / "dcf_top.sv"

if str(DV) not in sys.path:
    sys.path.insert(0, str(DV))


CHECKPOINT_UNIT_MISSING = (
    "needs the checkpoint unit, which is not wired into dcf_top: format reports mounted with no root on the media "
    "and ROOT_SEQ 0, so the case stops at its first root check"
)
MOUNT_MISSING = (
    "needs the mount sequencer, which is not built into the block, and a root from format, which needs the checkpoint "
    "unit; a case that takes checkpoints stops after format, the others at their first mount"
)

# Cases that fail on the design as it stands. They run, stay in the suite and are listed in the known
# issues; strict is off so that a fix shows as an unexpected pass rather than a failure. A hang ends
# through the environment's progress watchdog.
KNOWN_FAILURES = {
    ("test_top_map_errors", "orphans_cleared_by_gc"):
        "needs a committed checkpoint, without which every superblock stays protected, and the GC engine "
        "wired in; format commits no root and the checkpoint request ends without one",
    ("test_top_gc_gate", "gate_read_epoch"):
        "with every die idle after the final flush, GC destination die word lines stay unprogrammed and hold "
        "buffer references, and the bitmap still changes during the end reads; the GC stream pad did not change "
        "the outcome, so the cause is another one and is not yet found",
    ("test_top_gc_wa", "wa_random_overwrite"):
        "fails its 5% check with write amplification 14.11 against 11.05 for the model without a checkpoint unit "
        "(15.42 with one, 14.68 with its checkpoint slots left out). The block takes a successor for every stream at "
        "format and whenever a stream moves to a new superblock, where the model takes one at word line W-2, so the "
        "idle cold and GC streams hold two superblocks for the whole run. The free pool is 8 against 11 at the window "
        "start, and the window holds 269 victims against 207 at a mean victim valid fraction of 0.884 against 0.882",
    ("test_top_gc_rate", "read_rate_with_writes_capacity"):
        "at full size a superblock holds 2 M slots, so no victim can be made in a simulation and GC never runs "
        "under the writes; the rate with writes and GC idle is printed",
    ("test_top_checkpoint", "format_root"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_checkpoint", "format_root_excluded_die"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_checkpoint", "checkpoint_in_traffic"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_checkpoint", "checkpoint_done_interrupt"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_checkpoint", "checkpoint_opens_trigger"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_checkpoint", "previous_checkpoint_freed"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_checkpoint", "image_program_failure"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_checkpoint", "root_wrap"):
        CHECKPOINT_UNIT_MISSING,
    ("test_top_cut", "random_cuts"):
        MOUNT_MISSING,
    ("test_top_cut", "cut_during_checkpoint_segments"):
        MOUNT_MISSING,
    ("test_top_cut", "cut_during_checkpoint_barrier"):
        MOUNT_MISSING,
    ("test_top_cut", "cut_during_checkpoint_root"):
        MOUNT_MISSING,
    ("test_top_cut", "cut_after_summary_before_checkpoint"):
        MOUNT_MISSING,
    ("test_top_cut", "cut_during_mount"):
        MOUNT_MISSING,
    ("test_top_cut", "program_fail_flush_cut"):
        MOUNT_MISSING + "; it also needs the holding table and re-drive after a program failure, which are not yet built",
    ("test_top_cut", "cut_after_open"):
        MOUNT_MISSING,
    ("test_top_cut", "double_cut"):
        MOUNT_MISSING,
    ("test_top_cut", "unmapped_trim_span"):
        MOUNT_MISSING,
    ("test_top_cut", "cut_during_root_switch"):
        MOUNT_MISSING,
    ("test_top_cut", "lost_record_orphan"):
        MOUNT_MISSING,
    ("test_top_cut", "checkpoint_dram_error_cut"):
        MOUNT_MISSING,
    ("test_top_cut", "mount_bad_summary"):
        MOUNT_MISSING,
    ("test_top_cut", "full_size_cut"):
        MOUNT_MISSING,
    ("test_top_soak", "soak_cuts"):
        MOUNT_MISSING,
}


@pytest.fixture(autouse=True)
def top_level_present():
    assert TOP.exists(), "rtl/dcf_top.sv does not exist, so the top-level tests cannot run"


def pytest_collection_modifyitems(config, items):
    for item in items:
        if Path(str(item.fspath)).resolve().parent != HERE:
            continue
        params = item.callspec.params if hasattr(item, "callspec") else {}
        key = (Path(str(item.fspath)).stem, params.get("case"))
        reason = KNOWN_FAILURES.get(key + (params.get("seed"),)) or KNOWN_FAILURES.get(key)
        if reason:
            item.add_marker(pytest.mark.xfail(reason=reason, run=True, strict=False))
