Units
=====

This chapter gives, unit by unit, the ports and the rules that the neighbouring units rely on.
The behaviour seen at the block's ports is specified in the interface chapter.

Top level
---------

Registers
---------

Code table
----------

Job manager
-----------

AXI manager
-----------

Encoder
-------

Channel port
------------

Library
-------

Tier-1 engine microarchitecture
-------------------------------
