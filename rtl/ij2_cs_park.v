// Parked tile messages

module ij2_cs_park #(
    parameter WIDTH = 47,
    parameter DEPTH = 256,
    parameter ADDR_W = 8
) (
    input wire clk,
    input wire rst_n,

    // messages in, and out once the unit asks for them
    input wire in_valid,
    output wire in_ready,
    input wire [WIDTH-1:0] in_data,
    input wire release_open,
    output wire held,
    output wire out_valid,
    input wire out_ready,
    output wire [WIDTH-1:0] out_data,

    // errors
    output wire copy_unc,
    output wire both_unc,
    output wire err_cor
);

  localparam COUNT_W = ADDR_W + 1;
  localparam STATE_W = 2 * ADDR_W + COUNT_W + 2;
  localparam [COUNT_W-1:0] COUNT_LIMIT = DEPTH - 1;

  wire [STATE_W-1:0] state_q;
  reg [STATE_W-1:0] state_d;
  wire state_err;
  wire [ADDR_W-1:0] wr_ptr;
  wire [ADDR_W-1:0] rd_ptr;
  wire [COUNT_W-1:0] count;
  wire reading;
  wire head_valid;
  wire live_q;

  wire in_fire;
  wire out_fire;
  wire rd_issue;
  wire ram_en;
  wire ram_we;
  wire [ADDR_W-1:0] ram_addr;

  wire [1:0] rd_valid;
  wire [WIDTH-1:0] copy_data[0:1];
  wire [1:0] copy_cor;
  wire [1:0] copy_bad;

  reg [WIDTH-1:0] head_data_q;
  reg copy_unc_q;
  reg both_unc_q;

  // hold the ready low until the first edge after reset
  ij2_live u_live (
      .clk(clk),
      .rst_n(rst_n),
      .live(live_q)
  );

  // One entry stays unused, so the write pointer never reaches the read pointer from behind.
  assign in_ready = live_q && (count < COUNT_LIMIT);
  assign in_fire = in_valid && in_ready;
  assign out_valid = head_valid;
  assign out_fire = head_valid && out_ready;
  assign held = (count != {COUNT_W{1'b0}});

  // Read the oldest message only once the unit releases parked messages, so that no message
  // waits in the unprotected head register while the tile is open. A write has the port first.
  assign rd_issue = release_open && !head_valid && !reading && (rd_ptr != wr_ptr) && !in_fire;
  assign ram_en = in_fire || rd_issue;
  assign ram_we = in_fire;
  assign ram_addr = in_fire ? wr_ptr : rd_ptr;

  // step pointers, occupancy and the read stage
  always @(*) begin
    state_d = state_q;
    if (in_fire) begin
      state_d[0+:ADDR_W] = wr_ptr + 1'b1;
    end
    if (rd_issue) begin
      state_d[ADDR_W+:ADDR_W] = rd_ptr + 1'b1;
    end
    if (in_fire && !out_fire) begin
      state_d[2*ADDR_W+:COUNT_W] = count + 1'b1;
    end else if (out_fire && !in_fire) begin
      state_d[2*ADDR_W+:COUNT_W] = count - 1'b1;
    end
    if (rd_issue) begin
      state_d[STATE_W-2] = 1'b1;
    end else if (rd_valid[0]) begin
      state_d[STATE_W-2] = 1'b0;
    end
    if (rd_valid[0]) begin
      state_d[STATE_W-1] = 1'b1;
    end else if (out_fire) begin
      state_d[STATE_W-1] = 1'b0;
    end
  end

  ij2_vote_bit #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .d(state_d),
      .q(state_q),
      .err(state_err)
  );

  assign wr_ptr = state_q[0+:ADDR_W];
  assign rd_ptr = state_q[ADDR_W+:ADDR_W];
  assign count = state_q[2*ADDR_W+:COUNT_W];
  assign reading = state_q[STATE_W-2];
  assign head_valid = state_q[STATE_W-1];

  // Keep two copies, each a SECDED word of its own, because a damaged message would code
  // another tile or name another slot.
  genvar copy;
  generate
    for (copy = 0; copy < 2; copy = copy + 1) begin : g_copy
      ij2_ram_secded #(
          .DATA_W(WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk(clk),
          .rst_n(rst_n),
          .en(ram_en),
          .we(ram_we),
          .addr(ram_addr),
          .wdata(in_data),
          .rd_valid(rd_valid[copy]),
          .rdata(copy_data[copy]),
          .err_cor(copy_cor[copy]),
          .err_unc(copy_bad[copy])
      );
    end
  endgenerate

  // take the first copy unless it is damaged
  always @(posedge clk) begin
    if (rd_valid[0]) begin
      head_data_q <= (copy_bad[0] && !copy_bad[1]) ? copy_data[1] : copy_data[0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_unc_q <= 1'b0;
      both_unc_q <= 1'b0;
    end else begin
      copy_unc_q <= rd_valid[0] && (copy_bad[0] || copy_bad[1]);
      both_unc_q <= rd_valid[0] && copy_bad[0] && copy_bad[1];
    end
  end

  assign out_data = head_data_q;
  assign copy_unc = copy_unc_q;
  assign both_unc = both_unc_q;
  assign err_cor = state_err || (rd_valid[0] && (|copy_cor));

  // The second copy reads in step with the first.
  wire unused_valid = &{1'b0, rd_valid[1]};

endmodule
