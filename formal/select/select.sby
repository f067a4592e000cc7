# At most one SELECTED port, and a switchover, on the source selector at two ports
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
timeout 600
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top select_harness dnd_pkg.sv dnd_tick_if.sv dnd_sel_if.sv dnd_csr_if.sv dnd_source_select.sv select_harness.sv
prep -top select_harness

[files]
../../rtl/dnd_pkg.sv
../../rtl/if/dnd_tick_if.sv
../../rtl/if/dnd_sel_if.sv
../../rtl/if/dnd_csr_if.sv
../../rtl/servo/dnd_source_select.sv
select_harness.sv
