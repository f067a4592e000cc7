Merge queue
-----------

The merge queue holds the accepted messages of every port until the servo takes them.
Each port has its own FIFO of 8 entries, so the queue never needs more than one write
per FIFO in a cycle. An entry carries the message and its enqueue stamp, the
cycle count of the time bus (bus.cycle) in the cycle the port enqueued it. An arbiter
hands the oldest head to the servo on dnd_queue_if, with data = port number and message
(queue_msg_t). The queue never drops, duplicates or reorders a message.

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - NUM_PORTS
     - 8 (dnd_pkg::NUM_PORTS)
     - number of ports, a power of two from 2 to 8
   * - FIFO_DEPTH
     - 8
     - entries per port FIFO, a power of two of at least 2
   * - STAMP_W
     - 16 (CYCLE_W)
     - width of the enqueue stamp, the low bits of bus.cycle

The shipped block uses the defaults. The formal proof narrows FIFO_DEPTH and STAMP_W,
and nothing else should change them.

FIFO occupancy
~~~~~~~~~~~~~~

A message counts in its port's FIFO from the cycle after its enqueue (out.valid and
out.ready high on dnd_rx_if) up to and including the cycle before the queue first
presents it with out.valid on dnd_queue_if. The queue then holds it in its output
register, which is not part of any FIFO. out.ready to port p is low exactly when its
FIFO holds 8 messages, and low in reset. A full FIFO with a message taken from it in the
same cycle still reads full for that cycle.

So, for a testbench, the occupancy of port p in cycle c is the number of messages from p
enqueued before c, less those presented on out.valid in cycle c or earlier (counting the
one being presented in c).

Order
~~~~~

The queue presents the message with the oldest stamp among all messages it holds, with
the lowest port winning a tie. Stamps are compared modulo 2^16 (a is older than b when
(a - b) mod 2^16 is 2^15 or more), which holds as long as no message waits 2^15 cycles
or more. The servo takes every message within the full-queue drain of 4,096 cycles.
Because every port has the same latency, this order is the order of acceptance:
messages enqueued in earlier cycles come first, and messages enqueued in the same cycle
come out in port order. In cycle-0 terms of the ingress timing, messages come out
ordered by the valid cycle of their broadcast, then by port.

out.data stays constant while out.valid is high and out.ready low, and the queue takes
the next message only after the current one has been taken.

The arbiter works on the heads of the FIFOs in two pipeline stages. The first finds the
oldest head in each half of the ports (ports 0 to 3 and 4 to 7 in the shipped block) by
comparing every pair of the half at once and selecting the head that beats all the
others. The second compares the two results. Each stage thus holds one 16-bit compare and
a select. Stamps further apart than 2^15 can make three heads of one half beat each other
in a ring, and the half then gives its lowest valid port, so the queue keeps moving
even outside the order rule.

Latency
~~~~~~~

With the queue empty and out.ready high, a message enqueued in cycle a is presented
with out.valid in cycle a + 6. When more messages wait, a message presented in cycle y
and taken in cycle b is followed by the next one in cycle max(b + 1, y + 3). The arbiter
uses a snapshot only when every non-empty FIFO shows its head, so a message enqueued
into an empty FIFO in cycle a can hold the next presentation back to a + 6 as well.
Both figures are far below the servo's service time, and the testbench should rely only
on the order and the occupancy rule above, not on these cycle counts.

Reset
~~~~~

Reset empties every FIFO and the output register and holds out.ready low to every port.

Checks
~~~~~~

The bound checker (dnd_merge_queue_chk) keeps a model of the messages in acceptance
order, by cycle and then by port, and asserts that every message the servo takes is the
next one of the model (a_in_order). It also asserts the occupancy count against what
went in and out (a_conserved), ready against the occupancy, and the internal split of
each FIFO.

The formal job formal/merge proves with two ingress ports (NUM_PORTS = 2, FIFO_DEPTH = 2,
STAMP_W = 7) that accepted messages are neither lost nor duplicated. The harness tags
one accepted message by a free choice, remembers it and counts the messages accepted
ahead of it. It then asserts that when that count has run out, the message that leaves
is the tagged one, with its port and contents, and that nothing leaves an empty queue.
Because the tag can be any message, this covers every message. The link inputs, the
port configuration, ticks, window clears, the time bus and out.ready are free. A cover
shows a full FIFO while the tag waits, and the tag leaving afterwards.

The same job proves that every accepted message leaves within 43 cycles of its enqueue
when the servo takes each presented message by its fourth cycle on out.valid, a
narrowed form of the servo's 64-cycle budget. That bound is below the 64 cycles the
order rule needs at STAMP_W = 7, so under that servo rule the order proof above rests
on no unproved assumption about waiting times. doc/sections/formal.rst gives the lemma behind
the bound.
