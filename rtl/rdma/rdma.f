rtl/rdma/hce_rdma_split.sv
rtl/rdma/hce_rdma_timeout.sv
rtl/rdma/hce_rdma_slots.sv
rtl/rdma/hce_rdma_resv.sv
rtl/rdma/hce_rdma_jobs.sv
rtl/rdma/hce_rdma_drain.sv
rtl/rdma/hce_rdma_pack.sv
rtl/rdma/hce_rdma.sv
