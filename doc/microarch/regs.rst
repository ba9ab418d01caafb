Register file
=============

The register file (``phc_regs``) is the APB4 slave. It holds the three timing tables, the configuration
registers, the sticky error flags and the refresh counters, and reads status from the other units. The map
is in the interface specification (Register map).

Access
------

Every access completes in its access phase with no wait state, except one whose access phase begins while
the internal reset is asserted. That access phase waits with PREADY low for the release and completes in the
first released cycle. The decode checks alignment and matches the fixed offsets, the three table blocks (by
bits [9:8] and the word index) and the two counter blocks. Writes honour PSTRB byte by byte. Reads return
zero on a write or an error.

Tables and configuration
------------------------

Each table field is its own register, generated per point and per word, with its own width and its reset
value from the register-map include file. The configuration registers sit on one bus that the frequency
and power unit copies at a configuration load, so a write changes nothing in operation until then.

Switch start
------------

A START write is registered for one cycle as the switch request to the frequency and power unit. The busy
check includes that register, because the unit reports busy only from the following cycle.

Errors and counters
-------------------

The four error flags are set by their pulses, with a set winning over a W1C clear in the same cycle. An
access answered with PSLVERR sets its own flag. The ten 32-bit counters increment on the refresh engines'
one-cycle pulses and clear together on a CNT_CTRL write.

Known limits
------------

PREADY is gated by a copy of the released reset from the reset synchronizer, so no access completes while
the block is in reset and the reset tree stays off the APB data path.
