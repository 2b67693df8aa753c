`verilator_config
// Each part of the reader uses only a few fields of the shared job context.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd/aly_rd*.sv" -match "*signal are not used: 'job'*"
// Reads use one ID, so RID carries nothing the reader needs.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd/aly_rd_fetch.sv" -match "*'m_axi_rid'*"
// OKAY and EXOKAY are treated alike, so only RRESP[1] tells an error.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd/aly_rd_fetch.sv" -match "*'m_axi_rresp'*"
// Output FIFOs are filled against a credit count, so their push ready is only checked by the checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd/aly_rd_*.sv" -match "*'out_push_ready'*"
// The parameter FIFO space is taken from its ready, so its count is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd/aly_rd_re.sv" -match "*'param_count'*"
// The burst count is observed by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd/aly_rd.sv" -match "*'fetch_top_outstanding'*"
// The mantissa alignment reads only the mantissa field of its packed argument.
lint_off -rule UNUSEDSIGNAL -file "*rtl/rd/aly_rd_hdr.sv" -match "*'value'*"
