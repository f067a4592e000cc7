// Fit need of one VC's head and second frame: the duration rounded up to whole ns plus the fit
// margin, formed in two stages and compared against the window and the drop limit in a third.
// When the VC goes, the head stages load what the second frame's stages would have, so a
// frame keeps its formed need as it moves up. Each stage carries a known bit that is set
// only while the same frame has been in its place since the stage's input was taken.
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

  localparam int PRODUCT_W = FRAME_LEN_W + BYTE_TIME_W;
  localparam int PRODUCT_NS_W = PRODUCT_W - BYTE_FRAC_W;

  typedef struct packed {
    logic [PRODUCT_NS_W-1:0] ns;
    logic                    round_up;
  } product_t;

  // Products
  logic     [PRODUCT_W-1:0] head_product;
  logic     [PRODUCT_W-1:0] next_product;
  product_t                 head_product_d;
  product_t                 next_product_d;
  product_t                 head_product_q;
  product_t                 next_product_q;
  logic                     head_product_known_q;
  logic                     next_product_known_q;

  assign head_product = PRODUCT_W'(head_len) * PRODUCT_W'(byte_time);
  assign next_product = PRODUCT_W'(next_len) * PRODUCT_W'(byte_time);
  assign head_product_d = '{
          ns: head_product[PRODUCT_W-1:BYTE_FRAC_W],
          round_up: |head_product[BYTE_FRAC_W-1:0]
      };
  assign next_product_d = '{
          ns: next_product[PRODUCT_W-1:BYTE_FRAC_W],
          round_up: |next_product[BYTE_FRAC_W-1:0]
      };

  always_ff @(posedge clk) begin
    if (rst) begin
      head_product_known_q <= 1'b0;
      next_product_known_q <= 1'b0;
    end else begin
      head_product_known_q <= take ? next_valid : head_valid;
      next_product_known_q <= !take && next_valid;
    end
    head_product_q <= take ? next_product_d : head_product_d;
    next_product_q <= next_product_d;
  end

  // Needs
  logic [NEED_W-1:0] head_need_d;
  logic [NEED_W-1:0] next_need_d;
  logic [NEED_W-1:0] head_need_q;
  logic [NEED_W-1:0] next_need_q;
  logic              head_need_known_q;
  logic              next_need_known_q;

  assign head_need_d = NEED_W'(head_product_q.ns) + NEED_W'(overhead_margin) +
      NEED_W'(head_product_q.round_up);
  assign next_need_d = NEED_W'(next_product_q.ns) + NEED_W'(overhead_margin) +
      NEED_W'(next_product_q.round_up);

  // A change of link_rate makes every stage formed with the old byte time unknown
  always_ff @(posedge clk) begin
    if (rst) begin
      head_need_known_q <= 1'b0;
      next_need_known_q <= 1'b0;
    end else begin
      head_need_known_q <= rate_same && (take ? next_product_known_q && next_valid :
          head_product_known_q && head_valid);
      next_need_known_q <= rate_same && !take && next_product_known_q && next_valid;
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
