Unit boundaries
---------------

dnd_top connects its units through SystemVerilog interfaces (rtl/if/) with one modport
for each side. The testbench may watch these interface instances inside dnd_top
(time_bus, counter_ctl, lock, ticks, rx_path, queue, sel, pd, gate, loop, hold, csr) to
build its per-update trace. Their handshakes are:

.. list-table::
   :header-rows: 1

   * - interface
     - handshake
   * - dnd_counter_ctl_if
     - frequency word and step each on valid and ready; data is held while valid is high
       and ready low; a transfer happens on a cycle with both high
   * - dnd_lock_if
     - req is a level; grant rises once the lock holds and stays high with a constant
       snapshot until the cycle after req falls
   * - dnd_rx_if
     - valid is a one-cycle pulse per message; ready low means the FIFO is full, and a
       message offered then is dropped by the ingress port, never by the queue
   * - dnd_queue_if
     - valid and ready, data held while valid is high and ready low
   * - dnd_pd_if, dnd_gate_if, dnd_loop_if
     - req_valid is a one-cycle pulse and resp_valid a one-cycle pulse when the request
       is done; at most one request is outstanding on each
   * - dnd_hold_if
     - record is a level (high in TRACK); sample_valid, freeze and clear are one-cycle
       pulses; sample always carries the loop's current integrator; est_valid is a
       one-cycle pulse with a new estimate
   * - dnd_sel_if
     - upd_valid, commit, deselect and window_clear are one-cycle pulses; the proposal,
       the selection, the port states and babbling are levels
   * - dnd_tick_if
     - tick, grid and upd_tick are one-cycle pulses; pps is a level
