// Register port front end

module aly_cfg_port
  import aly_pkg::*;
#(
    localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2,
    localparam int unsigned RING_RAM_ADDR_W = $clog2(RING_WORDS / 2)
) (
    input logic clk,
    input logic rst_n,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic                   port_regs_write_valid,
    output logic [WORD_ADDR_W-1:0] port_regs_write_addr,
    output logic [AXIL_DATA_W-1:0] port_regs_write_data,
    input  logic                   regs_port_write_mapped,
    output logic [WORD_ADDR_W-1:0] port_regs_read_addr,
    input  logic [AXIL_DATA_W-1:0] regs_port_read_data,
    input  logic                   regs_port_read_mapped,

    input  logic [                1:0]                  ring_port_bank_free,
    output logic [                1:0]                  port_ring_enable,
    output logic                                        port_ring_write,
    output logic [RING_RAM_ADDR_W-1:0]                  port_ring_addr,
    output logic [    AXIL_DATA_W-1:0]                  port_ring_write_data,
    input  logic [                1:0][AXIL_DATA_W-1:0] ring_port_read_data
);

  // the top word-address bit selects the ring window
  localparam int unsigned RING_SEL = WORD_ADDR_W - 1;

  logic aw_full_q;
  logic [WORD_ADDR_W-1:0] aw_addr_q;
  logic w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic w_strobe_full_q;
  logic ar_full_q;
  logic [WORD_ADDR_W-1:0] ar_addr_q;
  logic ring_read_wait_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic rvalid_q;
  logic [1:0] rresp_q;
  logic [AXIL_DATA_W-1:0] rdata_q;

  logic aw_fire;
  logic w_fire;
  logic ar_fire;
  logic aw_is_ring;
  logic ar_is_ring;
  logic aw_bank;
  logic ar_bank;
  logic write_ok;
  logic b_free;
  logic r_free;
  logic read_reg_exec;
  logic ring_read_issue;
  logic ring_read_deliver;
  logic read_blocks_write;
  logic write_ready;
  logic ring_write_needed;
  logic write_exec;
  logic ring_write_exec;

  // Ready is the synchronized reset ANDed with a free holding register, so the
  // first handshake can complete on the edge after the synchronizer releases.
  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;
  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp = rresp_q;
  assign s_axil_rdata = rdata_q;

  assign aw_fire = s_axil_awvalid && s_axil_awready;
  assign w_fire = s_axil_wvalid && s_axil_wready;
  assign ar_fire = s_axil_arvalid && s_axil_arready;

  // decode held requests
  assign aw_is_ring = aw_addr_q[RING_SEL];
  assign ar_is_ring = ar_addr_q[RING_SEL];
  assign aw_bank = aw_addr_q[0];
  assign ar_bank = ar_addr_q[0];
  assign write_ok = w_strobe_full_q && (aw_is_ring || regs_port_write_mapped);
  assign b_free = !bvalid_q || s_axil_bready;
  assign r_free = !rvalid_q || s_axil_rready;

  // read scheduling
  assign read_reg_exec = ar_full_q && !ar_is_ring && r_free;
  assign ring_read_issue = ar_full_q && ar_is_ring && !ring_read_wait_q && !rvalid_q &&
      ring_port_bank_free[ar_bank];
  assign ring_read_deliver = ring_read_wait_q;

  // A held read that does not execute this cycle holds back the write, so a
  // read and a write accepted together return the value before the write.
  assign read_blocks_write = ar_full_q && !ring_read_wait_q && !read_reg_exec && !ring_read_issue;

  // write scheduling
  assign write_ready = aw_full_q && w_full_q && b_free && !read_blocks_write;
  assign ring_write_needed = aw_is_ring && w_strobe_full_q;
  assign write_exec = write_ready &&
      (!ring_write_needed || (ring_port_bank_free[aw_bank] && !ring_read_issue));
  assign ring_write_exec = write_exec && ring_write_needed;

  // register file requests
  assign port_regs_write_valid = write_exec && !aw_is_ring && write_ok;
  assign port_regs_write_addr = aw_addr_q;
  assign port_regs_write_data = w_data_q;
  assign port_regs_read_addr = ar_addr_q;

  // ring RAM requests, the read first
  always_comb begin
    port_ring_enable = '0;
    port_ring_write  = 1'b0;
    port_ring_addr   = aw_addr_q[RING_SEL-1:1];
    if (ring_read_issue) begin
      port_ring_enable[ar_bank] = 1'b1;
      port_ring_addr = ar_addr_q[RING_SEL-1:1];
    end else if (ring_write_exec) begin
      port_ring_enable[aw_bank] = 1'b1;
      port_ring_write = 1'b1;
    end
  end

  assign port_ring_write_data = w_data_q;

  // holding register state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q <= 1'b0;
      ar_full_q <= 1'b0;
      ring_read_wait_q <= 1'b0;
    end else begin
      if (aw_fire) begin
        aw_full_q <= 1'b1;
      end else if (write_exec) begin
        aw_full_q <= 1'b0;
      end

      if (w_fire) begin
        w_full_q <= 1'b1;
      end else if (write_exec) begin
        w_full_q <= 1'b0;
      end

      if (ar_fire) begin
        ar_full_q <= 1'b1;
      end else if (read_reg_exec || ring_read_deliver) begin
        ar_full_q <= 1'b0;
      end

      ring_read_wait_q <= ring_read_issue;
    end
  end

  // held addresses and data
  always_ff @(posedge clk) begin
    if (aw_fire) begin
      aw_addr_q <= s_axil_awaddr[AXIL_ADDR_W-1:2];
    end
    if (w_fire) begin
      w_data_q <= s_axil_wdata;
      w_strobe_full_q <= &s_axil_wstrb;
    end
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr[AXIL_ADDR_W-1:2];
    end
  end

  // write response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
      bresp_q  <= AXI_RESP_OKAY;
    end else begin
      if (write_exec) begin
        bvalid_q <= 1'b1;
        bresp_q  <= write_ok ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_bready) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // read response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rvalid_q <= 1'b0;
      rresp_q  <= AXI_RESP_OKAY;
    end else begin
      if (read_reg_exec || ring_read_deliver) begin
        rvalid_q <= 1'b1;
        rresp_q  <= (ring_read_deliver || regs_port_read_mapped) ? AXI_RESP_OKAY : AXI_RESP_SLVERR;
      end else if (s_axil_rready) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  // read data loads only with a response
  always_ff @(posedge clk) begin
    if (ring_read_deliver) begin
      rdata_q <= ring_port_read_data[ar_bank];
    end else if (read_reg_exec) begin
      rdata_q <= regs_port_read_mapped ? regs_port_read_data : '0;
    end
  end

endmodule
