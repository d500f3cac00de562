-f rtl/common/common.f
-f rtl/cmd/cmd.f
-f rtl/dma/dma.f
-f rtl/spm/spm.f
-f rtl/opf/opf.f
-f rtl/dpe/dpe.f
-f rtl/acc/acc.f
-f rtl/qnt/qnt.f
-f rtl/vpu/vpu.f
-f rtl/pwr/pwr.f
rtl/top/czn_done_merge.sv
rtl/top/czn_npu.sv
rtl/top/czn_npu_large.sv
