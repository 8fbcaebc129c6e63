Back-end rules
==============

The back end (ctg_dfft, ctg_cfar, ctg_aoa and the detection-list writer of ctg_out) is not built in this release. The rules below are fixed now because they change what is seen at the memory port and in the detection list, and the reference model and the test plan already follow them.

Phases and memory ordering
--------------------------

A frame in the back end runs DOPPLER, AOA and LIST in turn. DOPPLER ends only when CFAR has tested the last cell and ctg_cube reports that every Doppler write-back response has returned, because AXI does not order a read after an earlier write to the same address. No angle fetch can then read a record before its Doppler value is in memory.

The list header is built and written only after ctg_cube reports that the detection-list client has no record write outstanding. A record write that ends in SLVERR or DECERR therefore marks the frame bad before the header leaves, and the header carries the bad flag. The detection interrupt is raised when the header's own write response returns.

Local maximum
-------------

A cell that passes the CFAR test is reported only when it is a local maximum of its 3 x 3 neighbourhood, with the Doppler axis wrapping and the range edges cutting the neighbourhood. Equal values are broken by scan order, so a plateau of equal cells yields exactly one detection. Scan order runs over range bins from the longest range inward and, within a range bin, over Doppler bins 0 to Nc - 1. A neighbour that comes earlier in scan order must be strictly smaller than the cell, and a neighbour that comes later must be smaller or equal. Across the Doppler wrap the order follows the bin indices, so bin Nc - 1 comes after bin 0 of the same range bin.

Example: two saturated cells at Doppler bins Nc - 1 and 0 of one range bin. Bin 0 is earlier, so bin 0 needs bin Nc - 1 to be smaller or equal, which holds, and bin Nc - 1 needs bin 0 to be strictly smaller, which fails. One detection is reported, at bin 0.
