// Servo boundary requests. We hold the requests that wait for a message boundary (window
// restarts, software steps and PBO clears, holdover estimates, a changed free-run word, a
// failed source) and name the action the sequencer runs next, in priority order. The
// sequencer runs it while idle, and we retire the request in the same cycle. We also form
// the free-run word as an integrator value, (free_freq - F_nom) * 2^32 saturated.
module dnd_servo_boundary #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
) (
    input logic clk,
    input logic rst,
    input logic idle,
    input logic servo_step_pending,
    input dnd_pkg::loop_mode_e mode,
    input logic src_valid,
    input logic [dnd_pkg::PORT_W-1:0] src_port,
    input logic servo_enable,
    input logic [dnd_pkg::FREQ_W-1:0] free_freq,
    input dnd_pkg::sw_cmd_t sw_cmd,
    input logic [NUM_PORTS-1:0] window_clear,
    input logic sel_valid,
    input logic [dnd_pkg::PORT_W-1:0] sel_port,
    input logic prop_valid,
    input logic est_valid,
    input logic signed [dnd_pkg::INTEG_W-1:0] est,
    input logic step_done,
    input logic free_lo_en,
    input logic free_hi_en,
    output dnd_offset_pkg::boundary_act_e action,
    output logic take,
    output logic [dnd_pkg::PORT_W-1:0] restart_port,
    output dnd_pkg::step_t sw_step,
    output logic sw_step_busy,
    output logic signed [dnd_pkg::INTEG_W-1:0] est_q,
    output logic signed [dnd_pkg::INTEG_W-1:0] free_load
);

  import dnd_pkg::*;
  import dnd_offset_pkg::*;

  localparam int INTEG_SHIFT = INTEG_FRAC_W;
  localparam int FREE_LO_W = 32;
  localparam int FREE_HI_W = FREQ_W + 1 - FREE_LO_W;
  localparam int FREE_DIFF_W = FREQ_W + 1;
  localparam logic signed [INTEG_W-1:0] INTEG_MAX = {1'b0, {(INTEG_W - 1) {1'b1}}};
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = {1'b1, {(INTEG_W - 1) {1'b0}}};

  logic [NUM_PORTS-1:0] restart_pending;
  logic sw_step_pending;
  logic sw_step_active;
  logic pbo_clear_pending;
  logic est_pending;
  logic [FREQ_W-1:0] last_free;
  logic free_changed;
  logic src_failed;
  logic src_failed_q;
  logic no_proposal_q;
  logic [FREQ_W-1:FREE_LO_W] free_hi_q;
  logic [FREE_LO_W:0] free_lo;
  logic signed [FREE_DIFF_W-1:0] free_diff;

  logic want_restart;
  logic want_disable;
  logic want_holdover;
  logic want_commit;
  logic want_free_load;
  logic want_hold_load;
  logic run_restart;
  logic run_sw_step;
  logic run_pbo_clear;
  logic run_hold_load;

  assign src_failed = src_valid && !(sel_valid && sel_port == src_port);

  assign want_restart = restart_pending != '0;
  assign want_disable = !servo_enable && mode != MODE_FREE_RUN;
  assign want_holdover = src_failed && src_failed_q && !prop_valid && no_proposal_q;
  assign want_commit = prop_valid && servo_enable;
  assign want_free_load = mode == MODE_FREE_RUN && free_changed;
  assign want_hold_load = mode == MODE_HOLDOVER && est_pending;

  // Action priority
  always_comb begin
    if (servo_step_pending) begin
      action = ACT_SERVO_STEP;
    end else if (want_restart) begin
      action = ACT_RESTART;
    end else if (sw_step_pending) begin
      action = ACT_SW_STEP;
    end else if (pbo_clear_pending) begin
      action = ACT_PBO_CLEAR;
    end else if (want_disable) begin
      action = ACT_DISABLE;
    end else if (want_holdover) begin
      action = ACT_HOLDOVER;
    end else if (want_commit) begin
      action = ACT_COMMIT;
    end else if (src_failed) begin
      action = ACT_FAIL_WAIT;
    end else if (want_free_load) begin
      action = ACT_FREE_LOAD;
    end else if (want_hold_load) begin
      action = ACT_HOLD_LOAD;
    end else begin
      action = ACT_MESSAGE;
    end
  end

  // The sequencer starts a message only with this handshake
  assign take = idle && action == ACT_MESSAGE;

  assign run_restart = idle && action == ACT_RESTART;
  assign run_sw_step = idle && action == ACT_SW_STEP;
  assign run_pbo_clear = idle && action == ACT_PBO_CLEAR;
  assign run_hold_load = idle && action == ACT_HOLD_LOAD;

  // Lowest port with a pending restart
  always_comb begin
    restart_port = '0;
    for (int port = NUM_PORTS - 1; port >= 0; port--) begin
      if (restart_pending[port]) begin
        restart_port = PORT_W'(port);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      restart_pending <= '0;
      sw_step_pending <= 1'b0;
      sw_step_active <= 1'b0;
      pbo_clear_pending <= 1'b0;
      est_pending <= 1'b0;
      last_free <= FREQ_NOM;
      free_changed <= 1'b0;
      src_failed_q <= 1'b0;
      no_proposal_q <= 1'b0;
    end else begin
      if (run_restart) begin
        restart_pending <= (restart_pending & ~(NUM_PORTS'(1) << restart_port)) | window_clear;
      end else begin
        restart_pending <= restart_pending | window_clear;
      end

      if (run_sw_step) begin
        sw_step_pending <= 1'b0;
        sw_step_active  <= 1'b1;
      end else if (sw_cmd.step_req && !sw_step_pending && !sw_step_active) begin
        sw_step_pending <= 1'b1;
      end
      if (step_done) begin
        sw_step_active <= 1'b0;
      end

      if (run_pbo_clear) begin
        pbo_clear_pending <= sw_cmd.pbo_clear;
      end else if (sw_cmd.pbo_clear) begin
        pbo_clear_pending <= 1'b1;
      end

      if (run_hold_load) begin
        est_pending <= est_valid;
      end else if (est_valid && mode == MODE_HOLDOVER) begin
        est_pending <= 1'b1;
      end else if (mode != MODE_HOLDOVER) begin
        est_pending <= 1'b0;
      end

      if (free_lo_en) begin
        last_free <= free_freq;
      end
      free_changed  <= free_freq != last_free;
      src_failed_q  <= src_failed;
      no_proposal_q <= !prop_valid;
    end
  end

  // Request data
  always_ff @(posedge clk) begin
    if (sw_cmd.step_req && !sw_step_pending && !sw_step_active) begin
      sw_step <= sw_cmd.step;
    end
    if (est_valid && mode == MODE_HOLDOVER) begin
      est_q <= est;
    end
  end

  // Free-run word in two segments
  always_ff @(posedge clk) begin
    if (free_lo_en) begin
      free_hi_q <= free_freq[FREQ_W-1:FREE_LO_W];
      free_lo <= (FREE_LO_W + 1)'(free_freq[FREE_LO_W-1:0]) -
          (FREE_LO_W + 1)'(FREQ_NOM[FREE_LO_W-1:0]);
    end
    if (free_hi_en) begin
      free_diff[FREE_LO_W-1:0] <= free_lo[FREE_LO_W-1:0];
      free_diff[FREE_DIFF_W-1:FREE_LO_W] <= FREE_HI_W'(free_hi_q) -
          FREE_HI_W'(FREQ_NOM[FREQ_W-1:FREE_LO_W]) - FREE_HI_W'(free_lo[FREE_LO_W]);
    end
  end

  always_comb begin
    if (free_diff[FREE_DIFF_W-1:INTEG_W-INTEG_SHIFT-1] == '0 ||
        free_diff[FREE_DIFF_W-1:INTEG_W-INTEG_SHIFT-1] == '1) begin
      free_load = {free_diff[INTEG_W-INTEG_SHIFT-1:0], {INTEG_SHIFT{1'b0}}};
    end else begin
      free_load = free_diff[FREE_DIFF_W-1] ? INTEG_MIN : INTEG_MAX;
    end
  end

  assign sw_step_busy = sw_step_pending || sw_step_active;

endmodule
