# M61 sets the reset value of skip, the disarm flag of both time watches, to 1. The flag
# differs between the designs only until the watch's first load, which writes load_skip in
# both. Until then the watch is not active: run_on rises only with a swap or a run anchor
# and pend_on only with a pend anchor, and each of these loads that watch in the same
# cycle. So hit and skip_spent agree. The other reader of skip is ahead, which reaches the
# gate window only through run_term_q and pend_term_q, and least takes those only under
# run_use_q and pend_use_q. Both need their watch loaded (a swap reads the pending watch).
# A proof at the watch's own ports fails, because active is free there.
#
# The skip flags, the ahead nets and the window terms are left unmatched. The two term
# registers have no reset, but they reload from ahead in every cycle. The engine is split
# in two partitions. The control one holds the mode, the watch flags, the loads, the
# window's use flags and the window, and PDR proves it. k-induction cannot, because a state
# with the skip flags apart and the watch active is unreachable only through its history.
# The datapath one (sequencer, grids, time adders, targets and distances) reads none of
# the unmatched nets and keeps every register matched, so it is 1-inductive. It runs on
# yosys sat, which took about 100 s here where smtbmc had not finished its induction step
# after 150 s. That strategy has no x model of its own to switch, and the setundef lines
# leave no x in either design.
#
# eqy keeps one name for each net, which can be a port of a submodule, and a control net
# whose kept name falls in the datapath group is a free cut in the control partition.
# run_step is kept as advance of the sequencer, for example, and without it PDR finds a
# step with no hit. The control group therefore lists the port names of its nets too.

[match *]
gold-nomatch u_dut.u_run_watch.skip
gold-nomatch u_dut.u_pend_watch.skip
gold-nomatch u_dut.u_run_watch.ahead
gold-nomatch u_dut.u_pend_watch.ahead
gold-nomatch u_dut.run_ahead
gold-nomatch u_dut.pend_ahead
gold-nomatch u_dut.u_window.run_ahead
gold-nomatch u_dut.u_window.pend_ahead
gold-nomatch u_dut.u_window.run_lead
gold-nomatch u_dut.u_window.run_term_q
gold-nomatch u_dut.u_window.pend_term_q

[collect *]
# Control, then everything else
group /(?:clk|rst|sample_sec_cmp|sample_bus\.sec_cmp|cfg_mode|cfg_bus\.mode|cfg_pending|cfg_bus\.pending|gate_fit_en|gate_bus\.fit_en|gate_window|gate_bus\.window|u_dut\.(?:mode|mode_next|swap|swap_q|swap_due|run_step|pend_step|run_load|pend_load|run_load_skip|pend_load_skip|run_on|pend_on|run_on_next|pend_on_next|run_hit|pend_hit|run_anchor_load|pend_anchor_load|cancel|anchored|pending|pending_next|run_valid|run_valid_next|jump|jump_hit|jump_event|jump_seen|jump_q|has_list|after_run_step|after_swap|after_pend_step|after_run_load|after_pend_load|fit_now|fit_next|fit_first|list_start|pend_due|pend_next_due|run_want|pend_want|ordinary|valid_late|seconds|pend_below|pend_above|run_below|run_above|window)|u_dut\.u_(?:run|pend)_grid\.(?:ordinary|want)|u_dut\.u_seq\.(?:advance|swap)|u_dut\.u_(?:run|pend)_watch\.(?:armed|stale|recent|active|load|load_skip|hit|crossed|skip_spent|in_range|at_target|just_past|beyond|behind|behind_ok|ordinary|below|above|clk|rst)|u_dut\.u_window\.(?:run_use|run_use_q|pend_use|pend_use_q|run_known|pend_known|run_source|least|window|zero|zero_q|open|open_q|change_use|change_use_q|change_near|change_past|pend_at_change|pend_by_next|mode_next|fit_rise|swap|run_step|pend_step|after_run_step|after_swap|after_pend_step|after_run_load|after_pend_load|run_on|run_valid_next|pend_on|pending_next|pend_due|pend_next_due|same_second|second_before|second_after|clk|rst))$/
group /(?!(?:clk|rst|sample_sec_cmp|sample_bus\.sec_cmp|cfg_mode|cfg_bus\.mode|cfg_pending|cfg_bus\.pending|gate_fit_en|gate_bus\.fit_en|gate_window|gate_bus\.window|u_dut\.(?:mode|mode_next|swap|swap_q|swap_due|run_step|pend_step|run_load|pend_load|run_load_skip|pend_load_skip|run_on|pend_on|run_on_next|pend_on_next|run_hit|pend_hit|run_anchor_load|pend_anchor_load|cancel|anchored|pending|pending_next|run_valid|run_valid_next|jump|jump_hit|jump_event|jump_seen|jump_q|has_list|after_run_step|after_swap|after_pend_step|after_run_load|after_pend_load|fit_now|fit_next|fit_first|list_start|pend_due|pend_next_due|run_want|pend_want|ordinary|valid_late|seconds|pend_below|pend_above|run_below|run_above|window)|u_dut\.u_(?:run|pend)_grid\.(?:ordinary|want)|u_dut\.u_seq\.(?:advance|swap)|u_dut\.u_(?:run|pend)_watch\.(?:armed|stale|recent|active|load|load_skip|hit|crossed|skip_spent|in_range|at_target|just_past|beyond|behind|behind_ok|ordinary|below|above|clk|rst)|u_dut\.u_window\.(?:run_use|run_use_q|pend_use|pend_use_q|run_known|pend_known|run_source|least|window|zero|zero_q|open|open_q|change_use|change_use_q|change_near|change_past|pend_at_change|pend_by_next|mode_next|fit_rise|swap|run_step|pend_step|after_run_step|after_swap|after_pend_step|after_run_load|after_pend_load|run_on|run_valid_next|pend_on|pending_next|pend_due|pend_next_due|same_second|second_before|second_after|clk|rst))$).*/

[partition *]
name control u_dut.mode
name datapath u_dut.u_seq.cur_index

[strategy datapath]
use sat
depth 1
apply eq_egress_port.datapath

[strategy control]
use sby
engine abc pdr
apply eq_egress_port.control
