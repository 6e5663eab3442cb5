-f rtl/common/common.f
-f rtl/csr/csr.f
-f rtl/dma/dma.f
-f rtl/frontend/frontend.f
-f rtl/timing/timing.f
-f rtl/repack/repack.f
-f rtl/equalizer/equalizer.f
-f rtl/detector/detector.f
-f rtl/checker/checker.f
-f rtl/stats/stats.f
-f rtl/averager/averager.f
-f rtl/capture/capture.f
-f rtl/stream/stream.f
-f rtl/histo/histo.f
-f rtl/top/top.f
