rtl/map/dcf_map_pkg.sv
rtl/map/dcf_map_arbiter.sv
rtl/map/dcf_map_oplist.sv
rtl/map/dcf_map_mshr.sv
rtl/map/dcf_map_writeback.sv
rtl/map/dcf_map_lookup.sv
rtl/map/dcf_map_execute.sv
rtl/map/dcf_map_commit.sv
rtl/map/dcf_map_cache.sv
