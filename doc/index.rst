Marettimo-PTP documentation
===========================

Marettimo-PTP is a multi-port IEEE 1588 timestamping and servo core for
25GbE. It timestamps PTP event frames with DDMTD phase detection, edits
one-step Sync frames, and closes a frequency loop through the board PLL and a
time loop on its own time of day.

Contents
--------

* `User guide <user_guide.rst>`_: integration and programming sequences
* `Interface <interface.rst>`_: parameters, ports, APB4, commit, records,
  counters and interrupts
* `Register table <registers.csv>`_: every register field with its offset,
  access, reset value and range
* `Design specification <spec.rst>`_: units, arithmetic and timing
* `Verification <verification.rst>`_: testbenches, tests and results
* `Implementation <implementation.rst>`_: synthesis, constraints and timing
* `Design review <design_review.rst>`_: faults found in the architecture,
  their fixes and the tests that check them
