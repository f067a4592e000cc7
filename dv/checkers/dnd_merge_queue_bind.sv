// Merge queue assertions
bind dnd_merge_queue dnd_merge_queue_chk #(
    .NUM_PORTS (NUM_PORTS),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_merge_queue_chk (
    .clk       (clk),
    .rst       (rst),
    .rx_valid  (rx_valid),
    .rx_ready  (rx_ready),
    .rx_msg    (rx_msg),
    .write     (staged),
    .read      (read),
    .staged    (staged),
    .head_valid(head_valid),
    .pop       (pop),
    .count     (count),
    .unread    (unread),
    .out_valid (out.valid),
    .out_ready (out.ready),
    .out_data  (out.data)
);
