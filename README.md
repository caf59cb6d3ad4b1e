# Borax-CP

Borax-CP is a time-of-flight PET coincidence processor for up to 24 detector module links. It checks and calibrates
every single, sorts the link streams into one time-ordered stream, finds prompt and delayed coincidences, and delivers
them as TOF sinograms in DRAM and as list mode in a host ring. The block runs on one 384 MHz clock and targets ASAP7.

```
   link[0..N-1]                                    one per link
  AXI4-Stream 64b  --> link_rx --> calib --> reorder --> lane FIFO --+
                                     |          |                    |
                               calib tables   stats             merge tree --> frame gate
                                                                                  |
                                                              +-------------------+------------------+
                                                              |                                      |
                                                            coinc                           delay line and
                                                              |                            delayed window engine
                                                              +----------------+---------------------+
                                                                               |
                                                              lor (2:1 merge, sinogram and TOF bins)
                                                                   |                        |
                                                                  hist                    lmode <-- gates, stats
                                                                   |                        |
                                                            AXI4 master (hist)      AXI4 master (list mode)

   ctrl: AXI4-Lite registers, tables, frames and interrupt
```

## Build and test

You need Verilator, Yosys with slang, slang, Verible, Python 3 with cocotb 2.1 and pytest. `.ci/run` installs the
Python packages and the compiler cache on a fresh machine and then runs the same command:

```
make ci
```

This runs `make lint` (Verilator `-Wall` and slang on every unit and on the 24-link and 4-link builds), `make test`
(the cocotb tests under `dv/tests`) and `make elab` (Yosys elaboration with checks for latches, combinational loops,
undriven and multiply driven nets). `make model` runs the Murphi models in `model/` with rumur.

## Known issues

| Issue | Reason |
|---|---|
