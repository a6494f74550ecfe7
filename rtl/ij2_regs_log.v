// Event log with SECDED entries

`include "ij2_widths.vh"

module ij2_regs_log (
    input wire clk,
    input wire rst_n,

    // event sources, lowest first after the own event
    input wire [`IJ2_NEVSRC-1:0] ev_valid,
    output reg [`IJ2_NEVSRC-1:0] ev_ready,
    input wire [`IJ2_NEVSRC*`IJ2_EV_W-1:0] ev_data,
    input wire own_valid,
    output reg own_ready,
    input wire [`IJ2_EV_W-1:0] own_data,

    // host side
    input wire pop,
    output wire [`IJ2_LOG_COUNT_W-1:0] log_count,
    output wire [`IJ2_LOG_LOST_W-1:0] log_lost,
    output wire [`IJ2_EV_W-1:0] head_data,
    output wire overflow,
    output wire log_cor,
    output wire vote_cor,
    output wire vote_unc
);

  `include "ij2_defs.vh"

  localparam DEPTH = 32;
  localparam CODE_W = IJ2_EV_W + 8;

  // voted pointers, count and loss counter
  localparam ST_WR = 0;
  localparam ST_RD = 5;
  localparam ST_COUNT = 10;
  localparam ST_LOST = 16;
  localparam ST_W = 32;

  wire [ST_W-1:0] state_q;
  wire [ST_W-1:0] state_d;
  wire state_err_cor;
  wire state_err_unc;

  wire [4:0] wr_ptr_q = state_q[ST_WR+:5];
  wire [4:0] rd_ptr_q = state_q[ST_RD+:5];
  wire [5:0] count_q = state_q[ST_COUNT+:6];
  wire [15:0] lost_q = state_q[ST_LOST+:16];

  reg [IJ2_EV_W-1:0] pick_data;
  reg pick_valid;
  integer source;

  wire log_full;
  wire push_fire;
  wire drop_fire;
  wire pop_fire;
  wire [CODE_W-1:0] push_code;

  reg [CODE_W-1:0] log_mem_q[0:DEPTH-1];
  reg [CODE_W-1:0] head_code_q;
  reg head_valid_s1_q;
  reg [IJ2_EV_W-1:0] head_data_q;
  reg head_valid_s2_q;
  reg head_cor_q;
  wire [IJ2_EV_W-1:0] dec_data;
  wire dec_err_cor;

  // take one event per cycle
  always @* begin
    ev_ready   = {IJ2_NEVSRC{1'b0}};
    own_ready  = 1'b0;
    pick_valid = 1'b0;
    pick_data  = own_data;
    if (!rst_n) begin
      pick_valid = 1'b0;
    end else if (own_valid) begin
      own_ready  = 1'b1;
      pick_valid = 1'b1;
    end else begin
      for (source = IJ2_NEVSRC - 1; source >= 0; source = source - 1) begin
        if (ev_valid[source]) begin
          pick_valid = 1'b1;
          pick_data  = ev_data[source*IJ2_EV_W+:IJ2_EV_W];
        end
      end
      for (source = 0; source < IJ2_NEVSRC; source = source + 1) begin
        if (ev_valid[source] && !(|(ev_valid & ((1 << source) - 1)))) begin
          ev_ready[source] = 1'b1;
        end
      end
    end
  end

  // push, drop when full, and pop
  assign log_full = (count_q == DEPTH);
  assign push_fire = pick_valid & ~log_full;
  assign drop_fire = pick_valid & log_full;
  assign pop_fire = pop & (count_q != 6'd0);

  assign state_d[ST_WR+:5] = push_fire ? wr_ptr_q + 5'd1 : wr_ptr_q;
  assign state_d[ST_RD+:5] = pop_fire ? rd_ptr_q + 5'd1 : rd_ptr_q;
  assign state_d[ST_COUNT+:6] = count_q + {5'd0, push_fire} - {5'd0, pop_fire};
  assign state_d[ST_LOST+:16] = (drop_fire && lost_q != 16'hFFFF) ? lost_q + 16'd1 : lost_q;

  ij2_vote_word #(
      .WIDTH(ST_W),
      .RESET_VALUE({ST_W{1'b0}})
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .we(push_fire | drop_fire | pop_fire),
      .d(state_d),
      .q(state_q),
      .err_cor(state_err_cor),
      .err_unc(state_err_unc)
  );

  // encode and store
  ij2_secded_enc #(
      .DATA_W(IJ2_EV_W)
  ) u_enc (
      .data(pick_data),
      .code(push_code)
  );

  always @(posedge clk) begin
    if (push_fire) begin
      log_mem_q[wr_ptr_q] <= push_code;
    end
  end

  // read the head, then decode it in its own stage
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_s1_q <= 1'b0;
      head_valid_s2_q <= 1'b0;
      head_cor_q <= 1'b0;
    end else begin
      head_valid_s1_q <= (count_q != 6'd0);
      head_valid_s2_q <= head_valid_s1_q;
      head_cor_q <= head_valid_s1_q & dec_err_cor;
    end
  end

  always @(posedge clk) begin
    head_code_q <= log_mem_q[rd_ptr_q];
    head_data_q <= dec_data;
  end

  ij2_secded_dec #(
      .DATA_W(IJ2_EV_W)
  ) u_dec (
      .code(head_code_q),
      .data(dec_data),
      .err_cor(dec_err_cor),
      .err_unc()
  );

  assign log_count = count_q;
  assign log_lost  = lost_q;
  assign head_data = head_valid_s2_q ? head_data_q : {IJ2_EV_W{1'b0}};
  assign overflow  = drop_fire;
  assign log_cor   = pop_fire & head_cor_q;
  assign vote_cor  = state_err_cor;
  assign vote_unc  = state_err_unc;

endmodule
