# RAM mapping (ASAP7)

`km_ram_1p` and `km_ram_1r1w` are behavioural flop arrays unless `KM_ASAP7_MACROS` is defined
(the synthesis flow defines it). With it, an array of more than 4,096 bits (DEPTH × WIDTH) is
built from platform macros; 4,096 bits or fewer stay in flops.

| Wrapper | Macro family | Candidates | Unused pins |
|---|---|---|---|
| `km_ram_1p` (`km_ram_1p_asap7`) | fakeram, one port, no write mask | fakeram7_64x21, 64x25, 64x28, 64x256, 128x64, 256x32, 256x34, 256x256, 2048x39; fakeram_32x46, 64x20, 64x22, 256x64, 256x128, 512x8 | – |
| `km_ram_1r1w` (`km_ram_1r1w_asap7`) | fakeregfile, 1R1W | fakeregfile_32x46, 64x64, 128x64 | `wmask_in` tied to ones; `rclk` = `wclk` = clk |

Rule: one macro type per wrapper instance, tiled ceil(DEPTH / macro depth) deep by
ceil(WIDTH / macro width) wide. The type is chosen at elaboration for the least total footprint
from the LEF sizes, each macro grown by a 2 µm halo per side (the flow's MACRO_PLACE_HALO), fewer
macros on a tie. The high address bits pick the row (chip enable); the wrapper registers the row
and keeps the last read word in flops, so `rdata` holds after writes and idle cycles whatever the
macro output does. The read valid and row flops are reset by the wrapper's `rst_n` (each user's
own synchronized core reset), so after reset `rdata` comes from the hold register until the
first read; the hold register and the arrays are data and not reset, and the flop path has no
reset flops at all. Examples: 4,096 × 256 → 16 × fakeram7_256x256; 1,024 × 96 → 4 × 3
fakeram7_256x32; 4,096 × 12 → 8 × 2 fakeram_512x8.

Files, from `$(PLATFORM_DIR)`: `lef/<macro>.lef` in ADDITIONAL_LEFS and `lib/NLDM/<macro>.lib` in
ADDITIONAL_LIBS (both corners use the same file), for each macro the netlist instantiates
(`grep -o 'fake[a-z0-9_]*'` on the synthesized netlist lists them). The macros have no GDS
(GDS_ALLOW_EMPTY = fake.*). Their Verilog models in `verilog/` are not used: the fakeregfile model
there has the one-port pin list, and the fakeram model ORs write data into the word. Simulation
and lint of this path use the behavioural models in `dv/macro` (`make lint_asap7`, the
`*_asap7` tests).

Assumed, not checked by the platform files: a fakeregfile read of the address written on the same
edge returns the old word, as `km_ram_1r1w` promises.
