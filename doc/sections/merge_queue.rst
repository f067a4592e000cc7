Merge queue
-----------

The merge queue holds the accepted messages of all eight ports until the servo takes
them. Each port has its own FIFO of 8 entries, so the queue never needs more than one
write per FIFO in a cycle. An entry carries the message and its enqueue stamp, the
cycle count of the time bus (bus.cycle) in the cycle the port enqueued it. An arbiter
hands the oldest head to the servo on dnd_queue_if, with data = port number and message
(queue_msg_t). The queue never drops, duplicates or reorders a message.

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
