// Fit need of one VC's head and second frame: the duration rounded up to whole ns plus the fit
// margin, compared against the window and the drop limit. The lengths come late from the
// queues, so the first stage only registers them, with the byte time that the selector
// registers for the link rate of the same cycle, and the second forms the need from
// registers alone. When the VC goes, the head stages load what the second frame's stages
// would have, so a frame keeps its formed need as it moves up. Each stage carries a known
// bit that is set only while the same frame has been in its place since the stage's input
// was taken.
module dnd_egress_selector_duration
  import dnd_egress_pkg::*;
#(
    localparam int NEED_W   = FRAME_LEN_W + BYTE_TIME_W - BYTE_FRAC_W + 1,
    localparam int MARGIN_W = OVERHEAD_W + 1
) (
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   head_valid,
    input  logic [FRAME_LEN_W-1:0] head_len,
    input  logic                   next_valid,
    input  logic [FRAME_LEN_W-1:0] next_len,
    input  logic                   take,
    input  logic [BYTE_TIME_W-1:0] byte_time,
    input  logic [   MARGIN_W-1:0] overhead_margin,
    input  logic                   rate_same,
    input  logic                   fit_en,
    input  logic [   WINDOW_W-1:0] window,
    input  logic [     NEED_W-1:0] drop_limit,
    output logic                   head_known,
    output logic                   head_fit,
    output logic                   head_drop,
    output logic                   next_known,
    output logic                   next_fit,
    output logic                   next_drop
);

  localparam int SUM_W = NEED_W + BYTE_FRAC_W;

  // Lengths
  logic [FRAME_LEN_W-1:0] head_len_q;
  logic [FRAME_LEN_W-1:0] next_len_q;
  logic                   head_len_known_q;
  logic                   next_len_known_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      head_len_known_q <= 1'b0;
      next_len_known_q <= 1'b0;
    end else begin
      head_len_known_q <= take ? next_valid : head_valid;
      next_len_known_q <= !take && next_valid;
    end
    head_len_q <= take ? next_len : head_len;
    next_len_q <= next_len;
  end

  // Needs. Adding all ones below the ns point rounds the duration up, and the margin goes
  // in above it.
  logic [ SUM_W-1:0] round_margin;
  // The bits below the ns point only carry into the need
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ SUM_W-1:0] head_sum;
  logic [ SUM_W-1:0] next_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NEED_W-1:0] head_need_d;
  logic [NEED_W-1:0] next_need_d;
  logic [NEED_W-1:0] head_need_q;
  logic [NEED_W-1:0] next_need_q;
  logic              head_need_known_q;
  logic              next_need_known_q;

  assign round_margin = {NEED_W'(overhead_margin), {BYTE_FRAC_W{1'b1}}};
  assign head_sum = SUM_W'(head_len_q) * SUM_W'(byte_time) + round_margin;
  assign next_sum = SUM_W'(next_len_q) * SUM_W'(byte_time) + round_margin;
  assign head_need_d = head_sum[SUM_W-1:BYTE_FRAC_W];
  assign next_need_d = next_sum[SUM_W-1:BYTE_FRAC_W];

  // A change of link_rate makes every stage formed with the old byte time unknown
  always_ff @(posedge clk) begin
    if (rst) begin
      head_need_known_q <= 1'b0;
      next_need_known_q <= 1'b0;
    end else begin
      head_need_known_q <= rate_same && (take ? next_len_known_q && next_valid :
          head_len_known_q && head_valid);
      next_need_known_q <= rate_same && !take && next_len_known_q && next_valid;
    end
    head_need_q <= take ? next_need_d : head_need_d;
    next_need_q <= next_need_d;
  end

  // Fit and drop flags
  logic head_fit_d;
  logic next_fit_d;
  logic head_drop_d;
  logic next_drop_d;

  assign head_fit_d  = !fit_en || (head_need_q <= NEED_W'(window));
  assign next_fit_d  = !fit_en || (next_need_q <= NEED_W'(window));
  assign head_drop_d = head_need_q > drop_limit;
  assign next_drop_d = next_need_q > drop_limit;

  always_ff @(posedge clk) begin
    if (rst) begin
      head_known <= 1'b0;
      next_known <= 1'b0;
      head_fit   <= 1'b0;
      next_fit   <= 1'b0;
      head_drop  <= 1'b0;
      next_drop  <= 1'b0;
    end else begin
      head_known <= rate_same && (take ? next_need_known_q && next_valid :
          head_need_known_q && head_valid);
      next_known <= rate_same && !take && next_need_known_q && next_valid;
      head_fit <= take ? next_fit_d : head_fit_d;
      next_fit <= next_fit_d;
      head_drop <= take ? next_drop_d : head_drop_d;
      next_drop <= next_drop_d;
    end
  end

endmodule
