// Layout harness of dnd_servo with its interface ports brought out flat.
// Written by pnr/make_harness.py; edit that script rather than this file.
module dnd_servo_pnr
  import dnd_pkg::*;
#(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    input logic bus_valid,
    input time_t bus_now,
    input logic [CYCLE_W-1:0] bus_cycle,
    input logic [FREQ_W-1:0] bus_freq,
    input logic [EPOCH_W-1:0] bus_epoch,
    input logic bus_step_valid,
    input step_t bus_step,
    input logic ticks_pps,
    input logic ticks_tick,
    input logic ticks_grid,
    input logic ticks_upd_tick,
    input logic queue_valid,
    input queue_msg_t queue_data,
    output logic queue_ready,
    output logic ctl_freq_valid,
    output logic [FREQ_W-1:0] ctl_freq,
    output logic ctl_step_valid,
    output step_t ctl_step,
    input logic ctl_freq_ready,
    input logic ctl_step_ready,
    output logic pd_req_valid,
    output logic [3:0] pd_req_sec_low,
    output logic [NS_W-1:0] pd_req_ns,
    output logic [DIST_W-1:0] pd_req_path_delay,
    output stamp_t pd_req_stamp,
    output logic signed [OFS_W-1:0] pd_req_pbo,
    input logic pd_resp_valid,
    input logic signed [OFS_W-1:0] pd_resp_e,
    input logic signed [OFS_W-1:0] pd_resp_e_pbo,
    input logic signed [U_W-1:0] pd_resp_u,
    output logic gate_req_valid,
    output gate_op_e gate_req_op,
    output logic [PORT_W-1:0] gate_req_port,
    output logic signed [OFS_W-1:0] gate_req_value,
    output logic [PORT_W-1:0] gate_mean_port,
    input logic gate_resp_valid,
    input logic gate_resp_accept,
    input logic gate_resp_live,
    input logic gate_resp_real_step,
    input logic signed [OFS_W-1:0] gate_mean,
    output logic loop_req_valid,
    output loop_op_e loop_req_op,
    output logic loop_req_track,
    output logic signed [U_W-1:0] loop_req_u,
    output logic signed [INTEG_W-1:0] loop_req_load,
    input logic loop_resp_valid,
    input logic [FREQ_W-1:0] loop_resp_freq,
    input logic signed [INTEG_W-1:0] loop_resp_integ,
    input logic loop_resp_clamp_hi,
    input logic loop_resp_clamp_lo,
    output logic hold_record,
    output logic hold_sample_valid,
    output logic signed [INTEG_W-1:0] hold_sample,
    output logic hold_freeze,
    output logic hold_clear,
    output logic hold_clamp_hi,
    output logic hold_clamp_lo,
    input logic hold_est_valid,
    input logic signed [INTEG_W-1:0] hold_est,
    input logic [5:0] hold_fill,
    output logic sel_upd_valid,
    output logic [PORT_W-1:0] sel_upd_port,
    output logic sel_upd_live,
    output logic [QUAL_W-1:0] sel_upd_quality,
    output logic [ID_W-1:0] sel_upd_identity,
    output logic sel_commit,
    output logic sel_deselect,
    input logic sel_prop_valid,
    input logic [PORT_W-1:0] sel_prop_port,
    input logic sel_sel_valid,
    input logic [PORT_W-1:0] sel_sel_port,
    input port_state_e sel_state[NUM_PORTS],
    input logic [QUAL_W-1:0] sel_quality[NUM_PORTS],
    input logic [NUM_PORTS-1:0] sel_window_clear,
    input port_cfg_t csr_port_cfg[NUM_PORTS],
    input loop_cfg_t csr_loop_cfg,
    input sw_cmd_t csr_sw_cmd,
    output logic csr_sw_step_busy,
    output servo_events_t csr_servo_events,
    output loop_mode_e csr_mode,
    output logic csr_src_valid,
    output logic [PORT_W-1:0] csr_src_port,
    output pbo_t csr_pbo,
    output logic [QUAL_W-1:0] csr_own_quality,
    output logic [5:0] csr_hold_fill
);

  dnd_time_bus_if bus ();
  assign bus.valid = bus_valid;
  assign bus.now = bus_now;
  assign bus.cycle = bus_cycle;
  assign bus.freq = bus_freq;
  assign bus.epoch = bus_epoch;
  assign bus.step_valid = bus_step_valid;
  assign bus.step = bus_step;

  dnd_tick_if ticks ();
  assign ticks.pps = ticks_pps;
  assign ticks.tick = ticks_tick;
  assign ticks.grid = ticks_grid;
  assign ticks.upd_tick = ticks_upd_tick;

  dnd_queue_if queue ();
  assign queue.valid = queue_valid;
  assign queue.data  = queue_data;
  assign queue_ready = queue.ready;

  dnd_counter_ctl_if ctl ();
  assign ctl_freq_valid = ctl.freq_valid;
  assign ctl_freq = ctl.freq;
  assign ctl_step_valid = ctl.step_valid;
  assign ctl_step = ctl.step;
  assign ctl.freq_ready = ctl_freq_ready;
  assign ctl.step_ready = ctl_step_ready;

  dnd_pd_if pd ();
  assign pd_req_valid = pd.req_valid;
  assign pd_req_sec_low = pd.req_sec_low;
  assign pd_req_ns = pd.req_ns;
  assign pd_req_path_delay = pd.req_path_delay;
  assign pd_req_stamp = pd.req_stamp;
  assign pd_req_pbo = pd.req_pbo;
  assign pd.resp_valid = pd_resp_valid;
  assign pd.resp_e = pd_resp_e;
  assign pd.resp_e_pbo = pd_resp_e_pbo;
  assign pd.resp_u = pd_resp_u;

  dnd_gate_if gate ();
  assign gate_req_valid = gate.req_valid;
  assign gate_req_op = gate.req_op;
  assign gate_req_port = gate.req_port;
  assign gate_req_value = gate.req_value;
  assign gate_mean_port = gate.mean_port;
  assign gate.resp_valid = gate_resp_valid;
  assign gate.resp_accept = gate_resp_accept;
  assign gate.resp_live = gate_resp_live;
  assign gate.resp_real_step = gate_resp_real_step;
  assign gate.mean = gate_mean;

  dnd_loop_if loop ();
  assign loop_req_valid = loop.req_valid;
  assign loop_req_op = loop.req_op;
  assign loop_req_track = loop.req_track;
  assign loop_req_u = loop.req_u;
  assign loop_req_load = loop.req_load;
  assign loop.resp_valid = loop_resp_valid;
  assign loop.resp_freq = loop_resp_freq;
  assign loop.resp_integ = loop_resp_integ;
  assign loop.resp_clamp_hi = loop_resp_clamp_hi;
  assign loop.resp_clamp_lo = loop_resp_clamp_lo;

  dnd_hold_if hold ();
  assign hold_record = hold.record;
  assign hold_sample_valid = hold.sample_valid;
  assign hold_sample = hold.sample;
  assign hold_freeze = hold.freeze;
  assign hold_clear = hold.clear;
  assign hold_clamp_hi = hold.clamp_hi;
  assign hold_clamp_lo = hold.clamp_lo;
  assign hold.est_valid = hold_est_valid;
  assign hold.est = hold_est;
  assign hold.fill = hold_fill;

  dnd_sel_if #(.NUM_PORTS(NUM_PORTS)) sel ();
  assign sel_upd_valid = sel.upd_valid;
  assign sel_upd_port = sel.upd_port;
  assign sel_upd_live = sel.upd_live;
  assign sel_upd_quality = sel.upd_quality;
  assign sel_upd_identity = sel.upd_identity;
  assign sel_commit = sel.commit;
  assign sel_deselect = sel.deselect;
  assign sel.prop_valid = sel_prop_valid;
  assign sel.prop_port = sel_prop_port;
  assign sel.sel_valid = sel_sel_valid;
  assign sel.sel_port = sel_sel_port;
  assign sel.state = sel_state;
  assign sel.quality = sel_quality;
  assign sel.window_clear = sel_window_clear;

  dnd_csr_if #(.NUM_PORTS(NUM_PORTS)) csr ();
  assign csr.port_cfg = csr_port_cfg;
  assign csr.loop_cfg = csr_loop_cfg;
  assign csr.sw_cmd = csr_sw_cmd;
  assign csr_sw_step_busy = csr.sw_step_busy;
  assign csr_servo_events = csr.servo_events;
  assign csr_mode = csr.mode;
  assign csr_src_valid = csr.src_valid;
  assign csr_src_port = csr.src_port;
  assign csr_pbo = csr.pbo;
  assign csr_own_quality = csr.own_quality;
  assign csr_hold_fill = csr.hold_fill;

  dnd_servo #(
      .NUM_PORTS(NUM_PORTS)
  ) u_unit (
      .clk(clk),
      .rst(rst),
      .bus(bus.user),
      .ticks(ticks.user),
      .queue(queue.dst),
      .ctl(ctl.servo),
      .pd(pd.servo),
      .gate(gate.servo),
      .loop(loop.servo),
      .hold(hold.servo),
      .sel(sel.servo),
      .csr(csr.servo)
  );

endmodule
