# Menkib-DSP

Menkib-DSP is a dual-polarization coherent receiver DSP for QPSK and 16-QAM,
written in SystemVerilog. It takes four 8-bit ADC rails at two samples per
symbol and delivers 6-bit LLRs over AXI4-Stream, with an APB4 register file
and one clock for everything. The large build handles 64 symbols per clock
(36.8 GBd at 575 MHz), the small build 16, and the test build 4.

```
 ADC rails ──► ingress ──► MIMO equalizer ──► frequency offset ──► CPR ──► frame ──► slip ──► demapper ──► gearbox ──► skid ──► AXI4-Stream
   (4 x 8 bit)   │              ▲                                   │                                                               (6-bit LLRs)
                 ▼              │                                   │
                TED        adaptation ◄─────────────────────────────┘          acquisition control, monitor, capture
                 │
                 ▼                                APB4 ──► register file ──► settings of every unit, irq
       PLL frequency word
```

## Features

FEATURES

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, and the build file lists `mkb_test.f`, `mkb_small.f`, `mkb_large.f` |
| `dv/` | Top-level C++ harness and models, unit testbenches, formal harness, float model |
| `doc/` | Specification in reStructuredText, starting at `doc/interface.rst` and `doc/overview.rst` |
| `syn/` | Timing constraints |
| `sw/` | C register header |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools (see `tools/README.rst`) |

## Running

The test command is

```
make ci
```

which runs `make lint` (Verilator and slang on the three builds), `make test`
(every test in `dv/tests.mk` on the test build) and `make elab` (synthesis
elaboration of the three builds, refusing latches, loops, undriven and
multiply driven nets). `.ci/run` installs what it needs and calls it.
`make synth` runs synthesis outside CI.

## Measured results

RESULTS

## Known issues

KNOWN
