Levee-USBL datapath specification
=================================

This document gives the arithmetic of every stage that decides a field of a
Levee-USBL direction record, exactly enough to build a bit-exact model. The
front end up to the correlator is that of Levee-TDOA, given in the Levee-TDOA
datapath specification, and the fields seen at the ports are given in the
Levee-USBL interface specification.

Carrier phase
-------------

Association window
------------------

Unwrap
------

Direction solve
---------------

Limits
------
