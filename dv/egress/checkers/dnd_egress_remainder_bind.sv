// Remainder unit assertions
bind dnd_egress_remainder dnd_egress_remainder_chk #(
    .NUM_CLIENTS(NUM_CLIENTS)
) u_remainder_chk (
    .clk      (clk),
    .rst      (rst),
    .req      (req),
    .dividend (dividend_in),
    .divisor  (divisor_in),
    .ack      (ack),
    .done     (done),
    .remainder(remainder)
);
