from xdist.scheduler import LoadScheduling

# Wall time in minutes, build included, of the longest tests on a loaded 8-core machine, the top
# level's as the known issues give them and the units' from runs under pytest -n 2. The soak,
# pacing, cut and reset cases are estimates from single runs on a loaded machine, and the nine
# rounds of ninth_resume_position from its first three. Other top-level cases take about three
# minutes and other tests about one.
COSTS = {
    "dv/top/test_top_cut.py::test_top_cut[ninth_resume_position-1]": 60,
    "dv/top/test_top_soak.py::test_top_soak[soak_cuts-1]": 30,
    "dv/top/test_top_soak.py::test_top_soak[soak_cuts-2]": 30,
    "dv/top/test_top_soak.py::test_top_soak[soak_cuts-3]": 30,
    "dv/top/test_top_cut.py::test_top_cut[random_cuts-1]": 20,
    "dv/top/test_top_cut.py::test_top_cut[random_cuts-2]": 20,
    "dv/top/test_top_cut.py::test_top_cut[random_cuts-3]": 20,
    "dv/top/test_top_gc_wa.py::test_top_gc_wa": 28,
    "dv/top/test_top_full.py::test_top_full": 10,
    "dv/top/test_top_gc_rate.py::test_top_gc_rate": 10,
    "dv/top/test_top_cut.py::test_top_cut_full": 10,
    "dv/top/test_top_soak.py::test_top_soak": 15,
    "dv/top/test_top_pacing.py::test_top_pacing": 15,
    "dv/top/test_top_cut.py::test_top_cut": 8,
    "dv/top/test_top_reset.py::test_top_reset": 6,
    "dv/unit/alloc/test_alloc.py::test_write_alloc": 14,
    "dv/unit/frontend/test_frontend.py::test_frontend": 10,
    "dv/unit/mount/test_mount.py::test_mount": 8,
    "dv/unit/gc/test_victim_select.py::test_victim_select_full": 6,
    "dv/unit/map/test_map_cache.py::test_map_cache": 6,
    "dv/unit/gc_engine/test_gc_engine.py::test_gc_engine_full": 4,
    "dv/unit/gc/test_victim_select.py::test_victim_select_reduced": 4,
    "dv/unit/valid/test_valid_tracker.py::test_valid_tracker": 3,
    "dv/unit/checkpoint/test_checkpoint.py::test_checkpoint": 3,
}
TOP_COST = 3
DEFAULT_COST = 1

# a test that runs this long is never followed on its worker by a long one queued behind it
LONG = 3


def cost(nodeid):
    default = TOP_COST if nodeid.startswith("dv/top/") else DEFAULT_COST
    return COSTS.get(nodeid, COSTS.get(nodeid.partition("[")[0], default))


def pytest_collection_modifyitems(items):
    items.sort(key=lambda item: -cost(item.nodeid))


class LongestFirst(LoadScheduling):
    """Load scheduling that keeps one test queued on each worker.

    A worker runs its next test only when one more is queued behind it, so the queued test waits
    for the running one. While a long test runs, the test queued behind it is taken from the short
    end of the list, and long tests go to workers that run short ones.
    """

    def schedule(self):
        assert self.collection_is_completed
        if self.collection is None:
            if not self._check_nodes_have_same_collection():
                self.log("**Different tests collected, aborting run**")
                return
            self.collection = next(iter(self.node2collection.values()))
            self.pending[:] = range(len(self.collection))
        for node in self.nodes:
            self.check_schedule(node)

    def check_schedule(self, node, duration=0):
        if node.shutting_down:
            return
        queue = self.node2pending[node]
        while self.pending and len(queue) < 2:
            running_long = queue and cost(self.collection[queue[0]]) >= LONG
            index = self.pending.pop(-1 if running_long else 0)
            queue.append(index)
            node.send_runtest_some([index])
        if not self.pending:
            node.shutdown()


def pytest_xdist_make_scheduler(config, log):
    return LongestFirst(config, log)
