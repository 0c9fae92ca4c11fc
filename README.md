# Barito-DC

Barito-DC is the main device of two redundant fieldbus rings. It has four
gigabit GMII ports, keeps a 64-bit system time with a distributed-clock servo,
launches cyclic frames at exact system-time offsets, tracks every frame by tag
until it returns and moves the returned data into double-buffered process
images that application cores read over AXI. The RTL is SystemVerilog for the
ASAP7 PDK.

## Running the checks

```
make ci
```

runs lint, the unit and top-level tests under Verilator and the four-state
simulator, the synthesis lint and the mutants of the units whose tests pass,
and ends with a line `N passed, N failed`. `make help` lists the other
targets. `.ci/run` installs what the flow needs and runs the same command.

Tests register themselves in `dv/unit/*/tests.mk` and `dv/tb/tests.mk`.
A test that is known to fail is listed with its reason in
`dv/known_failures.txt`; it still runs and is reported, but does not fail
`make test`.

## Tools

The commands of the simulator, synthesis, the router and the equivalence
checker, and their versions, are in `tools/`, which `tools/README.rst`
describes.
