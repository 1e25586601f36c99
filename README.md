# amr_ofdm_rx

OFDM receiver baseband for one direct-conversion E-band radio channel:
eight complex 12-bit samples per cycle at 450 MHz in, 6-bit soft bits on a
288-bit AXI4-Stream out. The specification is in `doc/`.

## Test command

    make ci

`make ci` runs `make lint`, `make test`, `make elab` and `make mutants`.
Tool-specific commands are in `tools/`.
