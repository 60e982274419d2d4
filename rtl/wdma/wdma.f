# Write DMA and completion writer (needs rtl/pkg and rtl/common before it)
rtl/wdma/hce_wdma_pkg.sv
rtl/wdma/hce_wdma_split.sv
rtl/wdma/hce_wdma_align.sv
rtl/wdma/hce_wdma_pack.sv
rtl/wdma/hce_wdma_src.sv
rtl/wdma/hce_wdma_timeout.sv
rtl/wdma/hce_wdma_resp.sv
rtl/wdma/hce_wdma.sv
rtl/wdma/hce_cpl_writer.sv
