# Bounded proof of the DMA port rules, the stream priority, the discard and
# the capture drain, at 16-beat client buffers (32 in task deep) and a
# 16-cycle capture ring. Every client beat carries its client, region and
# beat number, so each written beat is checked against where it came from.
#   bmc_*    one free client with discard (stream, the client in the capture
#            slot, histogram, averager or record), free windows below
#            64 KiB of up to 8 KiB, depth 20
#   capture  the capture unit alone as client 1, free windows, port and
#            resets, depth 26
#   deep_*   fixed 4 KiB windows, an always ready port, streaming stream,
#            histogram, averager and record clients with free discard and
#            the capture, depth 40, which holds eight outstanding bursts and
#            full 16-beat bursts. The port rules, the region check, the
#            beat source check, the discard checks and the done and
#            capture checks run as five tasks. All checks in one task did
#            not pass step 32 in 840 s. The region and beat source checks
#            in one task took 630 s at a load of about 10 and were stopped
#            in step 37 at 1,800 s at a load of 32. Apart, the region check
#            took 140 to 160 s and the beat source check 280 to 320 s at a
#            load of 4 to 12. The beat source check of the averager alone
#            took as long as that of all clients, so it is not split by
#            client.
#   cover    the covers that show those states in the deep setting, and a
#            discard with bursts outstanding, depth 40
# With all five clients free at once, ABC bmc3 needed about twice the time
# for each further step and passed step 13 only after ten minutes, so the
# free clients are checked one at a time. Rules between clients are checked
# in the deep tasks.
[tasks]
bmc_stream bmc
bmc_capture bmc
bmc_histo bmc
bmc_average bmc
bmc_record bmc
capture
deep_port deep
deep_region deep
deep_source deep
deep_discard deep
deep_done deep
cover

[options]
bmc: mode bmc
bmc: depth 20
capture: mode bmc
capture: depth 26
deep: mode bmc
deep: depth 40
cover: mode cover
cover: depth 40
cover: vcd off
multiclock off

[engines]
bmc: abc bmc3
~bmc: smtbmc --nopresat bitwuzla

[script]
bmc_stream: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=1 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_capture: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=2 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_histo: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=4 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_average: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=8 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
bmc_record: read_slang --ignore-assertions -G SETTING=0 -G ACTIVE=16 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
capture: read_slang --ignore-assertions -G SETTING=1 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
deep: read_slang --ignore-assertions -G SETTING=2 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
cover: read_slang --ignore-assertions -G SETTING=2 wgx_pkg.sv wgx_fifo.sv wgx_ram_sp.sv wgx_ram_1r1w.sv fakeregfile_128x64.sv wgx_dma_stream_fifo.sv wgx_dma_region.sv wgx_dma_ring.sv wgx_dma.sv wgx_capture_pkg.sv wgx_capture_probe.sv wgx_capture_trigger.sv wgx_capture_ring.sv wgx_capture.sv wgx_dma_formal_pkg.sv wgx_dma_formal_core.sv --top wgx_dma_formal_core
rename wgx_dma_formal_core wgx_dma_formal_checked
~deep: read_slang wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_port: read_slang -G GROUP=1 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_region: read_slang -G GROUP=2 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_source: read_slang -G GROUP=5 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_discard: read_slang -G GROUP=4 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
deep_done: read_slang -G GROUP=3 wgx_pkg.sv wgx_dma_formal_pkg.sv wgx_dma_formal.sv --top wgx_dma_formal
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
