Known issues
============

Each line is a missing feature, a failing test, a missed target or a weakness
that is known, with its reason.

Features not built yet
----------------------

* The fault-injection campaign (detection rate and latency of single-bit
  upsets, a thousand clean runs) is not written.
* Read gate, read eye, write eye, two-dimensional Vref and tracking jobs are
  not yet exercised at the top level, and the training and drift targets are
  not yet measured.
* Line and branch coverage, formal proofs, synthesis timing and layout are not
  yet run.
