// Loopback stand-in for the testbench self-test

module ij2_tb_loopback
  import ij2_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [11:0] s_axil_awaddr,
    input  logic [ 2:0] s_axil_awprot,
    input  logic        s_axil_awvalid,
    output logic        s_axil_awready,
    input  logic [31:0] s_axil_wdata,
    input  logic [ 3:0] s_axil_wstrb,
    input  logic        s_axil_wvalid,
    output logic        s_axil_wready,
    output logic [ 1:0] s_axil_bresp,
    output logic        s_axil_bvalid,
    input  logic        s_axil_bready,
    input  logic [11:0] s_axil_araddr,
    input  logic [ 2:0] s_axil_arprot,
    input  logic        s_axil_arvalid,
    output logic        s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [ 1:0] s_axil_rresp,
    output logic        s_axil_rvalid,
    input  logic        s_axil_rready,
    output logic        irq,

    input  logic [ 3:0] s_pix_tvalid,
    output logic [ 3:0] s_pix_tready,
    input  logic [63:0] s_pix_tdata,
    input  logic [ 3:0] s_pix_tuser,
    input  logic [ 3:0] s_pix_tlast,

    output logic [  3:0] m_axi_awid,
    output logic [ 31:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  3:0] m_axi_bid,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,
    output logic [  3:0] m_axi_arid,
    output logic [ 31:0] m_axi_araddr,
    output logic [  7:0] m_axi_arlen,
    output logic [  2:0] m_axi_arsize,
    output logic [  1:0] m_axi_arburst,
    output logic [  3:0] m_axi_arcache,
    output logic [  2:0] m_axi_arprot,
    output logic         m_axi_arvalid,
    input  logic         m_axi_arready,
    input  logic [  3:0] m_axi_rid,
    input  logic [127:0] m_axi_rdata,
    input  logic [  1:0] m_axi_rresp,
    input  logic         m_axi_rlast,
    input  logic [  0:0] m_axi_ruser,
    input  logic         m_axi_rvalid,
    output logic         m_axi_rready,

    output logic [63:0] m_cs_tdata,
    output logic [ 7:0] m_cs_tkeep,
    output logic        m_cs_tlast,
    output logic [ 1:0] m_cs_tdest,
    output logic        m_cs_tvalid,
    input  logic        m_cs_tready
);

  // Model the two-flop reset synchronizer and the ready flop behind it
  logic [2:0] sync_q;
  logic live;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sync_q <= 3'b000;
    else sync_q <= {sync_q[1:0], 1'b1};
  end

  assign live = sync_q[2];

  // Per band: lines become transfers, the frame becomes SOC, samples, EOC
  byte unsigned line_bytes[4][$];
  byte unsigned ready_bytes[4][$];
  int ready_lengths[4][$];
  int line_count[4];
  bit in_frame[4];
  logic [3:0] stall;

  // registers and the height each frame number was given
  logic [31:0] regs[logic [11:0]];
  int frame_height[int];
  int frame_count[4];
  int band_height[4];
  logic aw_seen;
  logic w_seen;
  logic ar_seen;
  logic [11:0] aw_addr_q;
  logic [11:0] ar_addr_q;
  logic [31:0] w_data_q;
  logic [3:0] w_strb_q;
  logic commit_q;
  int rng_state;

  assign irq = 1'b0;
  // Delay each response by the two port slices that the block's AXI4-Lite channels pass
  logic [1:0] b_wait_q;
  logic [1:0] r_wait_q;

  assign s_axil_awready = live && !aw_seen && !s_axil_bvalid && b_wait_q == 2'b00;
  assign s_axil_wready = live && !w_seen && !s_axil_bvalid && b_wait_q == 2'b00;
  assign s_axil_arready = live && !ar_seen && !s_axil_rvalid && r_wait_q == 2'b00;

  function automatic logic [31:0] reg_value(logic [11:0] addr);
    case (addr)
      IJ2_REG_ID: return IJ2_ID_VALUE;
      IJ2_REG_VERSION: return IJ2_VERSION_VALUE;
      IJ2_REG_STATUS: return {29'd0, commit_q, 2'b00};
      IJ2_REG_CTRL: return {30'd0, commit_q, regs.exists(addr) ? regs[addr][0] : 1'b0};
      IJ2_REG_IMG_SIZE: return regs.exists(addr) ? regs[addr] : 32'h0100_0100;
      default: return regs.exists(addr) ? regs[addr] : 32'd0;
    endcase
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      regs.delete();
      frame_height.delete();
      frame_count = '{0, 0, 0, 0};
      rng_state = 1;
      stall <= 4'd0;
      for (int band = 0; band < 4; band++) begin
        line_bytes[band].delete();
        ready_bytes[band].delete();
        ready_lengths[band].delete();
        in_frame[band] = 0;
        line_count[band] = 0;
      end
      aw_seen <= 1'b0;
      w_seen <= 1'b0;
      ar_seen <= 1'b0;
      commit_q <= 1'b0;
      s_axil_bvalid <= 1'b0;
      s_axil_bresp <= 2'b00;
      b_wait_q <= 2'b00;
      r_wait_q <= 2'b00;
      s_axil_rvalid <= 1'b0;
      s_axil_rdata <= 32'd0;
      s_axil_rresp <= 2'b00;
    end else begin
      logic [11:0] addr;
      logic [31:0] data;
      logic [3:0] strb;
      addr = aw_addr_q;
      data = w_data_q;
      strb = w_strb_q;
      if (s_axil_awvalid && s_axil_awready) aw_addr_q <= s_axil_awaddr;
      if (s_axil_wvalid && s_axil_wready) begin
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end

      // Complete a write in the cycle after both halves arrived, as the block does; the shadow
      // set refuses writes during a commit
      b_wait_q <= {b_wait_q[0], 1'b0};
      if (b_wait_q[1]) s_axil_bvalid <= 1'b1;
      if (aw_seen && w_seen && !s_axil_bvalid && b_wait_q == 2'b00) begin
        logic [31:0] merged;
        aw_seen <= 1'b0;
        w_seen <= 1'b0;
        b_wait_q <= 2'b01;
        if (addr >= IJ2_REG_IMG_SIZE && addr < IJ2_REG_SHADOW_END && commit_q) begin
          s_axil_bresp <= 2'b10;
        end else begin
          s_axil_bresp <= 2'b00;
          merged = reg_value(addr);
          for (int lane = 0; lane < 4; lane++) if (strb[lane]) merged[8*lane+:8] = data[8*lane+:8];
          regs[addr] = merged;
          if (addr == IJ2_REG_CTRL && data[IJ2_CTRL_COMMIT]) commit_q <= 1'b1;
          if (addr == IJ2_REG_CTRL && data[IJ2_CTRL_WITHDRAW]) commit_q <= 1'b0;
        end
      end else begin
        if (s_axil_awvalid && s_axil_awready) aw_seen <= 1'b1;
        if (s_axil_wvalid && s_axil_wready) w_seen <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) s_axil_bvalid <= 1'b0;

      // reads, answered in the cycle after the address
      if (s_axil_arvalid && s_axil_arready) begin
        ar_seen   <= 1'b1;
        ar_addr_q <= s_axil_araddr;
      end else if (ar_seen) begin
        ar_seen  <= 1'b0;
        r_wait_q <= 2'b01;
      end else if (r_wait_q != 2'b00) begin
        r_wait_q <= {r_wait_q[0], 1'b0};
        if (r_wait_q[1]) begin
          s_axil_rvalid <= 1'b1;
          s_axil_rdata  <= reg_value(ar_addr_q);
          s_axil_rresp  <= 2'b00;
        end
      end else if (s_axil_rvalid && s_axil_rready) begin
        s_axil_rvalid <= 1'b0;
      end

      // The SOF that opens a frame number takes the commit
      for (int band = 0; band < 4; band++) begin
        if (s_pix_tvalid[band] && s_pix_tready[band] && s_pix_tuser[band]) begin
          int frame;
          frame = frame_count[band];
          if (!frame_height.exists(frame)) begin
            if (commit_q || frame == 0) frame_height[frame] = reg_value(IJ2_REG_IMG_SIZE) >> 16;
            else frame_height[frame] = frame_height[frame-1];
            commit_q <= 1'b0;
          end
          band_height[band] = frame_height[frame];
          frame_count[band]++;
        end
      end

      rng_state = rng_state * 1103515245 + 12345;
      stall <= rng_state[19:16] == 4'd0 ? 4'hF : 4'h0;
      for (int band = 0; band < 4; band++) begin
        if (s_pix_tvalid[band] && s_pix_tready[band]) begin
          logic [11:0] sample;
          sample = s_pix_tdata[16*band+:12];
          if (s_pix_tuser[band]) begin
            in_frame[band] = 1;
            line_count[band] = 0;
            line_bytes[band].delete();
            line_bytes[band].push_back(8'hFF);
            line_bytes[band].push_back(8'h4F);
          end
          if (in_frame[band]) begin
            line_bytes[band].push_back(sample[7:0]);
            line_bytes[band].push_back({4'd0, sample[11:8]});
            if (s_pix_tlast[band]) begin
              line_count[band]++;
              if (line_count[band] == band_height[band]) begin
                line_bytes[band].push_back(8'hFF);
                line_bytes[band].push_back(8'hD9);
                in_frame[band] = 0;
              end
              for (int i = 0; i < line_bytes[band].size(); i++) ready_bytes[band].push_back(line_bytes[band][i]);
              ready_lengths[band].push_back(line_bytes[band].size());
              line_bytes[band].delete();
            end
          end
        end
      end
    end
  end

  assign s_pix_tready = live ? ~stall : 4'd0;

  // Send whole transfers, bands in turn, with occasional gaps
  int current_band;
  int offset;
  logic sending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_cs_tvalid <= 1'b0;
      m_cs_tdata <= '0;
      m_cs_tkeep <= '0;
      m_cs_tlast <= 1'b0;
      m_cs_tdest <= '0;
      sending = 0;
      current_band = 0;
      offset = 0;
    end else if (live) begin
      if (m_cs_tvalid && m_cs_tready) begin
        m_cs_tvalid <= 1'b0;
        if (m_cs_tlast) begin
          void'(ready_lengths[current_band].pop_front());
          sending = 0;
          offset = 0;
          current_band = (current_band + 1) % 4;
        end
      end
      if (!sending) begin
        for (int step = 0; step < 4 && !sending; step++) begin
          if (ready_lengths[current_band].size() != 0) sending = 1;
          else current_band = (current_band + 1) % 4;
        end
      end
      if (sending && (!m_cs_tvalid || m_cs_tready) && rng_state[23:20] != 4'd3) begin
        int size;
        logic [63:0] beat_data;
        size = ready_lengths[current_band][0];
        m_cs_tvalid <= 1'b1;
        m_cs_tdest  <= 2'(current_band);
        beat_data = '0;
        for (int lane = 0; lane < 8; lane++) begin
          if (lane < size - offset) beat_data[8*lane+:8] = ready_bytes[current_band].pop_front();
        end
        m_cs_tdata <= beat_data;
        m_cs_tkeep <= size - offset >= 8 ? 8'hFF : 8'((1 << (size - offset)) - 1);
        m_cs_tlast <= size - offset <= 8;
        offset += 8;
      end
    end
  end

  // memory port idle
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = 3'd4;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = '0;
  assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = 1'b0;
  assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = live;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = 3'd4;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = '0;
  assign m_axi_arvalid = 1'b0;
  assign m_axi_rready = live;
endmodule
