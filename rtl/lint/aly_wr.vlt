`verilator_config
// Every write uses the one write ID, so the response ID carries nothing.
lint_off -rule UNUSEDSIGNAL -file "*aly_wr_issue.sv" -match "*m_axi_bid*"
// SLVERR and DECERR both have BRESP bit 1 set, and EXOKAY counts as OKAY.
lint_off -rule UNUSEDSIGNAL -file "*aly_wr_issue.sv" -match "*m_axi_bresp*"
// The order FIFO holds one entry per outstanding write, so it never fills, as the checker asserts.
lint_off -rule UNUSEDSIGNAL -file "*aly_wr_wdata.sv" -match "*order_ready*"
// Bytes are placed by stream order alone, so the subcarrier field is not read.
lint_off -rule UNUSEDSIGNAL -file "*aly_wr_demap.sv" -match "*llr_wr_item*"
