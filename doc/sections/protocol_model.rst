Protocol models
---------------

Two small Murphi models check the message protocol ahead of the RTL. ``make model`` runs
them outside CI (the model checker is the Debian package rumur, and its C output is
built with -O2 -mcx16). Both use the sizes at which requests first collide.

Messages, window and merge
~~~~~~~~~~~~~~~~~~~~~~~~~~

dv/murphi/dnd_messages.m has two masters sending three sequenced messages each through
links that hold two messages in flight. A link can deliver in any order, duplicate a
message, lose one, corrupt its check, or corrupt it so that it still passes the check
with any sequence number. A port can also be requalified, which clears its window. Two
faults of any kind are allowed in a run. The sequence space is 3 bits with a window of
two below the highest, so ahead by 1 or 2 moves the window, ahead by 3 is a candidate
and ahead by 4 to 7 is behind (the same split as 1..64, 65..511 and 512..1023 in the
design). The FIFOs hold two messages and the servo takes the oldest head, lowest port
on a tie, at any time.

The model checks that every accepted message reaches the servo exactly once
(conservation over the queue), that the servo sees each port's messages in acceptance
order, that stamps rise inside each FIFO, that without a window clear no message is
accepted twice, and that with no fault a fresh message next to the window is never
turned away. It explores about 10^7 states in about 90 s on 8 threads and finds no
error.

Writing the model settled four rules that ingress.rst states: a FIFO-full drop leaves
the window, the candidate and the bucket as they were; a far-ahead message always
replaces the candidate; the candidate lives for one following message; and a cleared
window accepts the next message as its new anchor. The last rule means a duplicate that
arrives just after a clear is accepted again, which is why the property on duplicates
holds only between clears. The servo sees such a message as one more sample, and the
outlier gate judges it like any other.

The model leaves out the rate limiter, the error flag, the strobe pairing and the
timestamps, which do not change which message is accepted or its order, and more than
two faults per run. The ingress pipeline reads and writes a port's window and bucket in
the same cycle (ingress.rst), so no cycle-level model of a read-to-write gap is needed.

Offers
~~~~~~

dv/murphi/dnd_offer.m follows one transmit port cycle by cycle through two broadcasts
in a row, as for a time message and its full-seconds message: the offer, the link's
commit or refusal, the withdrawal at the launch cycle and the launch. With a link that
answers only in a cycle in which it sees tx_valid, every broadcast gets exactly one
commit or refusal count and the link launches exactly the broadcasts the regenerator
counted as committed.

The same model with a link that may answer one cycle late finds a counterexample, which
``make model`` requires it to find: the link commits in the withdrawal cycle, the
regenerator has already counted a refusal, and the link launches a broadcast nobody
counted. This is why regenerator.rst ignores answers in cycles with tx_valid low and
ends the offer at L - 1, and a link must answer in the cycle it sees the offer. The
regenerator bench's late_answer test drives that case.
