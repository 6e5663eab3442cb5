// ---------------------------------------------------------------------------
// lint_waivers.vlt  Verilator lint waivers for the shipped build
// ---------------------------------------------------------------------------

`verilator_config

// Shared constants are used by some units only
lint_off -rule UNUSEDPARAM -file "*rtl/common/wgx_pkg.sv"

// Registers, queue and dispatch
// AXI4-Lite protection, strobes and address bits 1:0 are ignored by the map
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_csr.sv" -match "*i_axil_awprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_csr.sv" -match "*i_axil_arprot*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_csr.sv" -match "*i_axil_wstrb*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_csr.sv" -match "*'wr_addr'[1:0]*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_csr.sv" -match "*'i_axil_araddr'[1:0]*"
// Descriptor reserved fields and words a command does not use
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctrl.sv" -match "*'head*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctrl.sv" -match "*'i_abort_desc'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_check.sv" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_check.sv" -match "*'chan'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_check.sv" -match "*'i_desc'*"
// Data client responses matter only once data commands run in this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctrl.sv" -match "*'i_data_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctrl.sv" -match "*'i_rec_rsp'*"
// The per-gate measured flag is implied by the summary pulse
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctrl.sv" -match "*'i_gate_summary'*"
// Abort slots are tracked by the FIFO ready alone
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctrl.sv" -match "*'abt_fifo_count'*"
// The context queue follows first blocks only
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctx_queue.sv" -match "*'i_det_hdr'*"

// detector: only the target taps of the gate context are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/detector/wgx_detector.sv" -match "*i_ctx*"

// Sync, checker and statistics: gate contexts and pipeline records are read
// field by field, so parts of these packed signals are left unused
lint_off -rule UNUSEDSIGNAL -file "*rtl/checker/wgx_*.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checker/wgx_checker.sv" -match "*_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/checker/wgx_checker.sv" -match "*'k3_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stats/wgx_stats*.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stats/wgx_stats*.sv" -match "*'i_err'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stats/wgx_stats*.sv" -match "*'blk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stats/wgx_stats*.sv" -match "*'p?_r'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stats/wgx_stats_event.sv" -match "*'i_stage'*"

// Equalizer: stream records and the gate context arrive whole, and only some
// of their fields are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/wgx_equalizer.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/wgx_eq_error.sv" -match "*'i_chk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/wgx_eq_error.sv" -match "*'i_align'*"

// Front end and timing: each unit reads only its own fields of the shared
// context and sample records
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wgx_frontend.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing.sv" -match "*'i_fe'*"

// Front end and timing: the top bits of these steps, phases and table values
// are dropped by design after range limits or a modulo-T wrap
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wgx_frontend.sv" -match "*'dc_step'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/frontend/wgx_frontend.sv" -match "*'agc_step'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing.sv" -match "*'nco_period'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing_fit.sv" -match "*'i_length'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing_fit_angle.sv" -match "*_norm'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing_fit_angle.sv" -match "*'signed_error'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing_fit_line.sv" -match "*_total*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing_fit_record.sv" -match "*_total'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/timing/wgx_timing_fit_record.sv" -match "*'normal'*"

// Top level
// The timing probe and the aligned streams feed capture and the averager, which are not in this build
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/wgx_dsa.sv" -match "*'timing_probe'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/wgx_dsa.sv" -match "*'ablk'*"

// Engine commands carry a field named abort, which is also a C library name
lint_off -rule SYMRSVDWORD -file "*rtl/common/wgx_pkg.sv"

// Capture: the probe taps, the checker block, the gate context, the command
// and the DMA response arrive whole, and only some of their fields are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/wgx_capture_probe.sv" -match "*'i_*'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/wgx_capture_probe.sv" -match "*'hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/wgx_capture_trigger.sv" -match "*'i_chk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/wgx_capture_trigger.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/wgx_capture.sv" -match "*'i_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/capture/wgx_capture.sv" -match "*'i_dma_rsp'*"

// Stream and histogram: the gate context, sample records and DMA response
// arrive whole, and each unit reads only its own fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/wgx_stream.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/wgx_stream.sv" -match "*'i_chk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/wgx_stream.sv" -match "*'i_window'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/stream/wgx_stream.sv" -match "*'i_dma_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/histo/wgx_histo.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/histo/wgx_histo.sv" -match "*'i_det_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/histo/wgx_histo.sv" -match "*'i_fe'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/histo/wgx_histo.sv" -match "*'i_rblk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/histo/wgx_histo.sv" -match "*'i_err'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/histo/wgx_histo.sv" -match "*'i_dma_rsp'*"

// Averager: the gate context, the aligned block, the checker block, the command
// and the DMA response arrive whole, and only some of their fields are used
lint_off -rule UNUSEDSIGNAL -file "*rtl/averager/wgx_averager.sv" -match "*'i_ctx'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/averager/wgx_averager.sv" -match "*'i_align'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/averager/wgx_averager.sv" -match "*'i_chk'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/averager/wgx_averager.sv" -match "*'i_cmd'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/averager/wgx_averager.sv" -match "*'i_dma_rsp'*"

// The filter takes the repacked block whole, and its pass tag is carried
// around the filter by the equalizer
lint_off -rule UNUSEDSIGNAL -file "*rtl/equalizer/wgx_eq_fir.sv" -match "*'i_blk'*"

// Engine slots of the dispatcher read only some fields of the descriptor head
// and of the unit response, whose busy repeats what the slot already tracks
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_engine.sv" -match "*head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_engine.sv" -match "*'i_rsp'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_primary.sv" -match "*head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_primary.sv" -match "*'chan'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_primary.sv" -match "*'i_rsp'*"
// The per-gate measured flag is implied by the summary pulse
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_primary.sv" -match "*'i_gate_summary'*"
// Data client requests are watched for their open pulse only
lint_off -rule UNUSEDSIGNAL -file "*rtl/csr/wgx_cmd_ctrl.sv" -match "*'i_data_req'*"
