# Lehira-DMC

Lehira-DMC is a DDR5 RDIMM channel controller for ASAP7 at 320 MHz. It serves
four 512-bit AXI4 slave ports and drives two independent 40-bit subchannels at
5,120 MT/s through a decoded-command PHY interface with a 1:8 clock ratio. Ports,
core and the APB4 register port share one clock and one synchronous reset.

```
 s_axi0..3 ──► lh_axi ×4 ──► lh_map ×4 ──► VOQ per subchannel
   (ROB, WDB, ID order,                          │
    QoS, B and R)                                ▼
      ▲                     lh_subch[s]: insert ─► lh_sched ◄─► lh_bank
      │                                            │    ▲        lh_ref
      │                               row + column │    │ merge
      │                                   slots    ▼    │
      └──── ret ◄── lh_ecc decode ◄──────────── lh_phy ──► m_phy0/1
                    lh_ecc encode ─────────────────▲
 s_apb ─► lh_csr (shadow and apply, lock, counters, irq)
```

## Features

See the known-issues list below for what is not built yet.

## Documents

| document | contents |
|---|---|
| doc/interface.rst | ports, registers, ordering and error rules, timing rounding, test configuration |
| doc/architecture.rst | units, records, unit ports and pipelines |
| doc/verification.rst | test plan, cover points and how tests are run |
| doc/design_review.rst | review findings with their fixes and tests |
| doc/ordering_model.rst | the Murphi model of the ordering rules |
| sw/lh_regs.h | register header for software, used by the testbench |

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, and GCC. The test
command, which CI runs, is:

```
make lint test elab
```

`make model` runs the ordering model (Debian package rumur) outside CI.

## Results

## Known issues
