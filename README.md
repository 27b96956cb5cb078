# Mudminnow-FTL

Mudminnow-FTL is a hardware flash translation layer for a 16-channel, 8-way NVMe SSD controller. It owns the logical-to-physical map of the drive and turns host commands into die-addressed flash work, moving only buffer addresses and map entries.

This tree currently holds the shared package, the RAM wrappers and the common blocks with their tests. The units are added as they pass their own tests.

## Build and test

The test command is:

```
make lint test elab
```

| target | what it runs |
| --- | --- |
| `lint` | Verilator `-Wall` and slang on every build in `syn/builds.txt` |
| `test` | every testbench under `dv/` through `scripts/run_tests.py` |
| `elab` | Yosys `read_slang` on every build, failing on latches, loops, undriven or multiply driven nets |
| `model` | the Murphi models in `dv/murphi/` (needs the Debian package `rumur`, not run in CI) |
