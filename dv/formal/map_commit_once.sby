[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 8

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS dcf_pkg.sv dcf_map_pkg.sv dcf_map_commit.sv dcf_map_commit_formal.sv --top dcf_map_commit_formal
prep -top dcf_map_commit_formal

[files]
rtl/dcf_pkg.sv
rtl/map/dcf_map_pkg.sv
rtl/map/dcf_map_commit.sv
dv/formal/dcf_map_commit_formal.sv
