// Dispatcher fence tables

module ij2_disp_fence (
    input wire clk,
    input wire rst_n,

    input wire [7:0] fence_win,
    input wire       fence_clear,

    // charged fault being applied, and the dispatch of this cycle
    input  wire       fault_counted,
    input  wire       fault_apply,
    input  wire [2:0] fault_eng,
    output wire       fault_fences,
    input  wire       dispatch,
    input  wire [2:0] dispatch_eng,

    output wire [7:0] fenced,
    output wire [7:0] err_cor,
    output wire [7:0] unc_new
);

  `include "ij2_defs.vh"

  localparam FENCE_W = 10;

  // A word holds the fence bit, the armed bit and the jobs dispatched since the last charged
  // fault.
  wire [FENCE_W-1:0] fence_q[0:IJ2_NENG-1];
  reg [FENCE_W-1:0] fence_d[0:IJ2_NENG-1];
  reg [IJ2_NENG-1:0] fence_we;
  wire [IJ2_NENG-1:0] fence_err_unc;
  reg [IJ2_NENG-1:0] unc_seen_q;
  reg [3:0] unfenced_count;
  wire [FENCE_W-1:0] fault_word;

  genvar eng_index;
  generate
    for (eng_index = 0; eng_index < IJ2_NENG; eng_index = eng_index + 1) begin : g_fence
      ij2_vote_word #(
          .WIDTH(FENCE_W),
          .RESET_VALUE({FENCE_W{1'b0}})
      ) u_fence (
          .clk(clk),
          .rst_n(rst_n),
          .we(fence_we[eng_index]),
          .d(fence_d[eng_index]),
          .q(fence_q[eng_index]),
          .err_cor(err_cor[eng_index]),
          .err_unc(fence_err_unc[eng_index])
      );
      assign fenced[eng_index] = fence_q[eng_index][9];
    end
  endgenerate

  // A word without majority is cleared, and its error is reported one cycle late, so the flag
  // of the cycle after the clear is ignored.
  assign unc_new = fence_err_unc & ~unc_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unc_seen_q <= {IJ2_NENG{1'b0}};
    end else begin
      unc_seen_q <= unc_new;
    end
  end

  // decide whether the fault fences its engine
  integer count_index;
  always @* begin
    unfenced_count = 4'd0;
    for (count_index = 0; count_index < IJ2_NENG; count_index = count_index + 1) begin
      unfenced_count = unfenced_count + {3'd0, ~fenced[count_index]};
    end
  end

  assign fault_word = fence_q[fault_eng];
  assign fault_fences = fault_counted & ~fault_word[9] & fault_word[8] &
      (fault_word[7:0] < fence_win) & (unfenced_count > 4'd1);

  // update the words: clear, then fault, then dispatch
  integer eng;
  always @* begin
    for (eng = 0; eng < IJ2_NENG; eng = eng + 1) begin
      fence_d[eng]  = fence_q[eng];
      fence_we[eng] = 1'b0;
      if (fence_clear || unc_new[eng]) begin
        fence_d[eng]  = {FENCE_W{1'b0}};
        fence_we[eng] = 1'b1;
      end else if (fault_apply && fault_counted && fault_eng == eng[2:0]) begin
        fence_we[eng] = ~fence_q[eng][9];
        if (fault_fences) begin
          fence_d[eng] = {1'b1, 1'b0, 8'd0};
        end else begin
          fence_d[eng] = {1'b0, 1'b1, 8'd0};
        end
      end else if (dispatch && dispatch_eng == eng[2:0] && fence_q[eng][8] &&
                   fence_q[eng][7:0] != 8'hFF) begin
        fence_d[eng]  = {fence_q[eng][9:8], fence_q[eng][7:0] + 8'd1};
        fence_we[eng] = 1'b1;
      end
    end
  end

endmodule
