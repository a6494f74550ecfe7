// Tier-2 pass lengths for termination on each pass

`include "ij2_widths.vh"

module ij2_t2_seg (
    input wire clk,
    input wire rst_n,

    // sequencer and the block in hand
    input wire [`IJ2_T2_STATE_W-1:0] state,
    input wire item_ready,
    input wire [`IJ2_ADDR_W-1:0] rec_base,
    input wire [`IJ2_DESC_BLK_W-1:0] k,
    input wire [`IJ2_RES_NPASS_W-1:0] np,
    input wire [`IJ2_RES_NPASS_W-1:0] prev_pass,
    input wire [`IJ2_RES_LEN_W-1:0] prev_len,

    // lengths read and coded
    output wire seg_mode,
    output wire read_done,
    output reg err,
    output reg [`IJ2_RES_LEN_W-1:0] max_len,
    output wire last,
    output reg [`IJ2_RES_LEN_W-1:0] item,
    output wire rd_valid,
    output wire rd_cor,
    output wire rd_unc,

    // memory read port
    output wire mem_ar_valid,
    input wire mem_ar_ready,
    output wire [`IJ2_ADDR_W-1:0] mem_ar_addr,
    output wire [`IJ2_LEN_W-1:0] mem_ar_len,
    input wire mem_r_valid,
    input wire [`IJ2_DATA_W-1:0] mem_r_data,
    input wire mem_r_err
);

  `include "ij2_defs.vh"
  `include "ij2_t2_states.vh"

  localparam PASS_W = IJ2_RES_NPASS_W;
  localparam LEN_W = IJ2_RES_LEN_W;

  reg [IJ2_ADDR_W-1:0] addr_q;
  reg [7:0] left_q;
  reg [IJ2_ADDR_W-1:0] next_addr_q;
  reg [7:0] next_left_q;
  reg [PASS_W-1:0] count_q;
  reg [PASS_W-1:0] index_q;
  reg [LEN_W-1:0] last_len_q;

  wire [4:0] burst;
  wire [4:0] next_burst;
  wire [IJ2_ADDR_W-1:0] seg_addr;
  wire [4:0] seg_burst;
  wire ar_fire;
  wire [LEN_W-1:0] length;
  wire [LEN_W-1:0] rdata;

  // beats of a burst that stops at the end of the records or of a 4 KB page
  function [4:0] burst_of;
    input [7:0] beat;
    input [7:0] left;
    reg [8:0] to_page;
    begin
      to_page = 9'd256 - {1'b0, beat};
      burst_of = ({1'b0, left} < 9'd16 && {1'b0, left} <= to_page) ? left[4:0] :
          ((to_page < 9'd16) ? to_page[4:0] : 5'd16);
    end
  endfunction

  // Keep the request after the current one in flops, so that the late read accept only selects
  // between two registered addresses and never drives the step.
  assign seg_mode = (state == S_K_SEGRD);
  assign burst = burst_of(addr_q[11:4], left_q);
  assign next_burst = burst_of(next_addr_q[11:4], next_left_q);
  assign seg_addr = addr_q + {21'd0, prev_pass, 4'd0};
  assign seg_burst = burst_of(seg_addr[11:4], {1'b0, np});
  assign ar_fire = seg_mode && (left_q != 8'd0) && mem_ar_ready;
  assign mem_ar_valid = seg_mode && (left_q != 8'd0);
  assign mem_ar_addr = addr_q;
  assign mem_ar_len = burst[3:0] - 4'd1;
  assign length = mem_r_data[LEN_W-1:0] - last_len_q;
  assign read_done = (count_q == np) && (left_q == 8'd0);
  assign last = (index_q + 1'b1 == np);

  ij2_ram_secded #(
      .DATA_W(LEN_W),
      .DEPTH (1 << PASS_W),
      .ADDR_W(PASS_W)
  ) u_seg_ram (
      .clk(clk),
      .rst_n(rst_n),
      .en((seg_mode && mem_r_valid) || state == S_K_SEGR),
      .we(seg_mode),
      .addr(seg_mode ? count_q : index_q),
      .wdata(length),
      .rd_valid(rd_valid),
      .rdata(rdata),
      .err_cor(rd_cor),
      .err_unc(rd_unc)
  );

  always @(posedge clk) begin
    case (state)
      S_K_CODE: begin
        addr_q <= rec_base + {10'd0, k, IJ2_REC_PASS_OFF[10:0]};
      end
      S_K_SEGADR: begin
        addr_q <= seg_addr;
        left_q <= {1'b0, np};
        next_addr_q <= seg_addr + {23'd0, seg_burst, 4'd0};
        next_left_q <= {1'b0, np} - {3'd0, seg_burst};
        count_q <= {PASS_W{1'b0}};
        last_len_q <= prev_len;
        max_len <= {LEN_W{1'b0}};
        err <= 1'b0;
      end
      S_K_SEGRD: begin
        if (ar_fire) begin
          addr_q <= next_addr_q;
          left_q <= next_left_q;
          next_addr_q <= next_addr_q + {23'd0, next_burst, 4'd0};
          next_left_q <= next_left_q - {3'd0, next_burst};
        end
        if (mem_r_valid) begin
          count_q <= count_q + 1'b1;
          last_len_q <= mem_r_data[LEN_W-1:0];
          err <= err | mem_r_err;
          if (length > max_len) begin
            max_len <= length;
          end
        end
      end
      S_K_SEGLB: begin
        index_q <= {PASS_W{1'b0}};
      end
      S_K_SEGW: begin
        if (rd_valid) begin
          item <= rdata;
        end
      end
      S_K_SEGP: begin
        if (item_ready) begin
          index_q <= index_q + 1'b1;
        end
      end
      default: begin
      end
    endcase
  end

  // Fields this block leaves unused, gathered for the linter.
  wire unused_inputs = &{1'b0, mem_r_data, burst[4]};

endmodule
