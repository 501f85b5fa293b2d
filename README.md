# Sweetfern-LLC system-cache slice

A 2 MiB, 16-way, memory-side system-cache slice in SystemVerilog. The slice sits behind the mesh's address
hash, serves a credit-based mesh port upstream, fetches and writes back lines through a 512-bit AXI4 master,
and is configured over APB4.

```
            mesh request / write data                      APB4
                      |                                      |
               +------v------+                        +------v------+
               |   ingress   |<--- maintenance -------|  registers  |
               +------+------+                        +-------------+
                      | one issue slot
               +------v------+    +---------------+   +-------------+
               | tag pipeline|<-->| victim select |<->| partitions  |
               |   P0 .. P3  |    +---------------+   +-------------+
               +--+---+---+--+<-->  predictor / sampler
                  |   |   |
        +---------+   |   +-----------+
        v             v               v
  +-----------+  +---------+    +-----------+
  | data array|  |  MSHRs  |    | write-back|
  |  P4 .. P7 |  | + fill  |    |  + tracker|
  +-----+-----+  +----+----+    +-----+-----+
        |             |               |
  +-----v-------------v--+      +-----v-----+
  | stash and response   |      | AXI4      |
  +----------+-----------+      | master    |
             |                  +-----------+
       mesh response
```

## Status

The specification is in `doc/` (interface, microarchitecture, design review). The common library (SECDED
codec, RAM wrappers with their ASAP7 macro mapping, FIFO, arbiters, reset synchronizer) is written and tested.
The units of the slice are being brought up; the top level does not build yet, and no performance figure has
been measured.

## Use

The test command, which CI runs:

```
make lint elab test
```

| target | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on each build in `rtl/*.f` |
| `make elab` | Yosys (`read_slang`) finds no latch, combinational loop, undriven or multiply driven net |
| `make test` | every unit test in `dv/unit/`, then the top-level tests when they exist |
| `make model` | the Murphi protocol models (outside CI) |

Tools: Verilator 5.052, slang, Yosys with `read_slang`, GNU make, g++ and Python 3.
