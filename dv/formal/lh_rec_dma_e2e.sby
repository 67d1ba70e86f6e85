# lh_rec_dma across its sub-units: records from the inputs to W, and the ring indices, by bounded checks
[tasks]
records
ring
ring4
cover_records
cover_ring
cover_ring4

[options]
records: mode bmc
records: depth 11
ring: mode bmc
ring: depth 20
ring4: mode bmc
ring4: depth 20
cover_records: mode cover
cover_records: depth 12
cover_ring: mode cover
cover_ring: depth 16
cover_ring4: mode cover
cover_ring4: depth 16

[engines]
smtbmc bitwuzla

[script]
records: read_slang -D E2E_RECORDS -D RING_LOG2_FV=1 --top lh_rec_dma lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rr_arb.sv lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_rec_dma_srcq.sv lh_rec_dma_intake.sv lh_rec_dma_ramq.sv lh_rec_dma_fetch.sv lh_rec_dma_burst.sv lh_rec_dma_cpl.sv lh_rec_dma.sv lh_rec_dma_e2e_fv.sv
cover_records: read_slang -D E2E_RECORDS -D RING_LOG2_FV=1 --top lh_rec_dma lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rr_arb.sv lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_rec_dma_srcq.sv lh_rec_dma_intake.sv lh_rec_dma_ramq.sv lh_rec_dma_fetch.sv lh_rec_dma_burst.sv lh_rec_dma_cpl.sv lh_rec_dma.sv lh_rec_dma_e2e_fv.sv
ring: read_slang -D RING_LOG2_FV=1 --top lh_rec_dma lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rr_arb.sv lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_rec_dma_srcq.sv lh_rec_dma_intake.sv lh_rec_dma_ramq.sv lh_rec_dma_fetch.sv lh_rec_dma_burst.sv lh_rec_dma_cpl.sv lh_rec_dma.sv lh_rec_dma_e2e_fv.sv
cover_ring: read_slang -D RING_LOG2_FV=1 --top lh_rec_dma lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rr_arb.sv lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_rec_dma_srcq.sv lh_rec_dma_intake.sv lh_rec_dma_ramq.sv lh_rec_dma_fetch.sv lh_rec_dma_burst.sv lh_rec_dma_cpl.sv lh_rec_dma.sv lh_rec_dma_e2e_fv.sv
ring4: read_slang -D RING_LOG2_FV=2 --top lh_rec_dma lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rr_arb.sv lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_rec_dma_srcq.sv lh_rec_dma_intake.sv lh_rec_dma_ramq.sv lh_rec_dma_fetch.sv lh_rec_dma_burst.sv lh_rec_dma_cpl.sv lh_rec_dma.sv lh_rec_dma_e2e_fv.sv
cover_ring4: read_slang -D RING_LOG2_FV=2 --top lh_rec_dma lh_pkg.sv lh_rec_dma_pkg.sv lh_fifo.sv lh_rr_arb.sv lh_ram_1r1w.sv fakeregfile_32x46.sv fakeregfile_64x64.sv lh_rec_dma_srcq.sv lh_rec_dma_intake.sv lh_rec_dma_ramq.sv lh_rec_dma_fetch.sv lh_rec_dma_burst.sv lh_rec_dma_cpl.sv lh_rec_dma.sv lh_rec_dma_e2e_fv.sv

# Descriptor fetch and completion unit cut for the records, intake and main FIFO for the ring indices
records: cutpoint w:head_valid w:head_addr w:head_length w:head_irq w:head_bad w:rerr w:rerr_addr w:rerr_resp w:fetch_idle w:o_axi_arvalid w:o_axi_araddr w:o_axi_rready w:alloc_slot w:table_room w:wb_valid w:wb_addr w:wb_count w:wb_status w:o_axi_bready w:b_data w:b_wb w:cpl_lost_valid w:cpl_lost w:berr w:berr_addr w:berr_resp w:berr_wb w:head w:evt_done w:cnt_records w:cnt_completions w:cnt_bad_desc w:cnt_bresp_err w:cpl_idle
cover_records: cutpoint w:head_valid w:head_addr w:head_length w:head_irq w:head_bad w:rerr w:rerr_addr w:rerr_resp w:fetch_idle w:o_axi_arvalid w:o_axi_araddr w:o_axi_rready w:alloc_slot w:table_room w:wb_valid w:wb_addr w:wb_count w:wb_status w:o_axi_bready w:b_data w:b_wb w:cpl_lost_valid w:cpl_lost w:berr w:berr_addr w:berr_resp w:berr_wb w:head w:evt_done w:cnt_records w:cnt_completions w:cnt_bad_desc w:cnt_bresp_err w:cpl_idle
ring: cutpoint w:o_mrec_level w:o_hrec_ready w:q_push w:q_push_data w:in_lost w:in_drop w:in_loss_made w:intake_empty w:q_count w:q_valid w:q_data
cover_ring: cutpoint w:o_mrec_level w:o_hrec_ready w:q_push w:q_push_data w:in_lost w:in_drop w:in_loss_made w:intake_empty w:q_count w:q_valid w:q_data
ring4: cutpoint w:o_mrec_level w:o_hrec_ready w:q_push w:q_push_data w:in_lost w:in_drop w:in_loss_made w:intake_empty w:q_count w:q_valid w:q_data
cover_ring4: cutpoint w:o_mrec_level w:o_hrec_ready w:q_push w:q_push_data w:in_lost w:in_drop w:in_loss_made w:intake_empty w:q_count w:q_valid w:q_data
setundef -undriven -anyseq
prep -top lh_rec_dma

[files]
../../rtl/pkg/lh_pkg.sv
../../rtl/dma/lh_rec_dma_pkg.sv
../../rtl/common/lh_fifo.sv
../../rtl/common/lh_rr_arb.sv
../../rtl/common/lh_ram_1r1w.sv
../../build/formal/models/fakeregfile_32x46.sv
../../build/formal/models/fakeregfile_64x64.sv
../../rtl/dma/lh_rec_dma_srcq.sv
../../rtl/dma/lh_rec_dma_intake.sv
../../rtl/dma/lh_rec_dma_ramq.sv
../../rtl/dma/lh_rec_dma_fetch.sv
../../rtl/dma/lh_rec_dma_burst.sv
../../rtl/dma/lh_rec_dma_cpl.sv
../../rtl/dma/lh_rec_dma.sv
lh_rec_dma_e2e_fv.sv
