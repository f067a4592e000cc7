# One grant or drop per cycle, and grants only on a ready link, on the frame selector at two VCs
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top egress_grant_harness dnd_egress_pkg.sv dnd_egress_gate_if.sv dnd_egress_sel_cfg_if.sv dnd_egress_selector_pick.sv dnd_egress_selector_duration.sv dnd_egress_selector_inflight.sv dnd_egress_selector.sv egress_grant_harness.sv
prep -top egress_grant_harness

[files]
../../rtl/egress/dnd_egress_pkg.sv
../../rtl/egress/if/dnd_egress_gate_if.sv
../../rtl/egress/if/dnd_egress_sel_cfg_if.sv
../../rtl/egress/dnd_egress_selector_pick.sv
../../rtl/egress/dnd_egress_selector_duration.sv
../../rtl/egress/dnd_egress_selector_inflight.sv
../../rtl/egress/dnd_egress_selector.sv
egress_grant_harness.sv
