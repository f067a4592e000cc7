# The eligible top-ranked VC goes as soon as it can, on the frame selector at two VCs
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top egress_progress_harness dnd_egress_pkg.sv dnd_egress_gate_if.sv dnd_egress_sel_cfg_if.sv dnd_egress_selector_pick.sv dnd_egress_selector_duration.sv dnd_egress_selector_inflight.sv dnd_egress_selector.sv egress_progress_harness.sv
prep -top egress_progress_harness

[files]
../../rtl/egress/dnd_egress_pkg.sv
../../rtl/egress/if/dnd_egress_gate_if.sv
../../rtl/egress/if/dnd_egress_sel_cfg_if.sv
../../rtl/egress/dnd_egress_selector_pick.sv
../../rtl/egress/dnd_egress_selector_duration.sv
../../rtl/egress/dnd_egress_selector_inflight.sv
../../rtl/egress/dnd_egress_selector.sv
egress_progress_harness.sv
