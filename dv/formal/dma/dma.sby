# ---------------------------------------------------------------------------
# dma.sby  Bounded proofs of the DMA and capture drain
# ---------------------------------------------------------------------------
# Depth 40 of the deep and cover tasks reaches eight outstanding bursts and
# full 16-beat bursts.
#
# With all five clients free at once, ABC bmc3 needed about twice the time
# for each further step and passed step 13 only after ten minutes. The free
# clients are therefore checked one at a time (bmc_*), and the rules between
# clients in the deep tasks.
#
# Each check group of the wrapper (GROUP) is a deep task of its own, because
# all deep checks in one task did not pass step 32 in 840 s. The region and
# beat source checks in one task were stopped in step 37 at 1,800 s at a
# load of 32.
#
# The beat source and done groups took up to 1,664 s and 1,791 s in a CI run
# at a load of about 25, so each is split into a head task of steps 0 to 35
# and a tail task of steps 36 to 39 (skip 36). The tail does not assume the
# checks of the skipped steps, so the pair checks at least what one task of
# depth 40 checks. At load averages of 2 to 14 the head and tail tasks took
# 171 to 280 s, against 349 s and 262 s for the whole groups at 3 to 20.
#
# A split by property gains little here. The beat source check of the
# averager alone took as long as that of all clients, its beat number field
# alone took 245 to 358 s against 349 s for the whole check, and the done
# accounting alone took 231 to 280 s against 262 s with the capture drain
# checks.

[tasks]
bmc_stream bmc
bmc_capture bmc
bmc_histo bmc
bmc_average bmc
bmc_record bmc
capture
deep_port deep whole
deep_region deep whole
deep_source_head deep head
deep_source_tail deep tail
deep_discard deep whole
deep_done_head deep head
deep_done_tail deep tail
cover

[options]
bmc: mode bmc
bmc: depth 20
capture: mode bmc
capture: depth 26
deep: mode bmc
whole: depth 40
head: depth 36
tail: depth 40
tail: skip 36
cover: mode cover
cover: depth 40
cover: vcd off
multiclock off

[engines]
bmc: abc bmc3
~bmc: smtbmc --nopresat bitwuzla

[script]
bmc_stream: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=1 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_capture: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=2 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_histo: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=4 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_average: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=8 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_record: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=16 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
capture: read_slang --ignore-assertions -G SETTING=1 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
deep: read_slang --ignore-assertions -G SETTING=2 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
cover: read_slang --ignore-assertions -G SETTING=2 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv wgx_add_fast.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
rename wgx_dma_formal_core wgx_dma_formal_checked
~deep: read_slang wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_port: read_slang -G GROUP=1 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_region: read_slang -G GROUP=2 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_source_head: read_slang -G GROUP=5 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_source_tail: read_slang -G GROUP=5 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_discard: read_slang -G GROUP=4 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_done_head: read_slang -G GROUP=3 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_done_tail: read_slang -G GROUP=3 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
delete =wgx_dma_formal_core
rename wgx_dma_formal_checked wgx_dma_formal_core
hierarchy -top wgx_dma_formal
flatten
prep -top wgx_dma_formal
opt_mem
memory_map
opt

[files]
rtl/common/wgx_pkg.sv
rtl/common/wgx_fifo.sv
rtl/common/wgx_ram_sp.sv
rtl/common/wgx_ram_1r1w.sv
rtl/common/wgx_add_fast.sv
dv/macros/fakeregfile_128x64.sv
rtl/dma/wgx_dma_stream_fifo.sv
rtl/dma/wgx_dma_region.sv
rtl/dma/wgx_dma_ring.sv
rtl/dma/wgx_dma.sv
rtl/capture/wgx_capture_pkg.sv
rtl/capture/wgx_capture_probe.sv
rtl/capture/wgx_capture_trigger.sv
rtl/capture/wgx_capture_ring.sv
rtl/capture/wgx_capture.sv
dv/formal/dma/wgx_dma_formal_pkg.sv
dv/formal/dma/wgx_dma_formal_core.sv
dv/formal/dma/wgx_dma_formal.sv
