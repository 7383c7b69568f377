Verification
============

All tests are C++ Verilator tests with assertions on (``--assert``), built from random
initial state (``--x-initial unique``) and run with ``+verilator+rand+reset+2`` and a
named seed. Bound checker modules (``tests/checkers/``) hold the assertions; they are
bound in test builds only. ``make test`` runs every test below; each prints ``PASS`` or
``FAIL`` with its name and measured figures.

Expected values come from the C++ reference models in ``tests/model/`` (arithmetic,
instruction-level sequencer, keypad and display timing) and from the vector files in
``tests/cases/``, which a short Python script generates and checks against Python's
``decimal`` module. The models are written from this specification, not from the RTL.
