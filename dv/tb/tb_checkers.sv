// Checker self-test

module tb_checkers;
  import ij2_tb_pkg::*;

  typedef logic [IJ2_DESC_W-1:0] desc_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) if (!rst_n) armed <= 1'b1;

  // dispatcher ports
  logic cst_desc_valid = 0;
  logic cst_desc_ready = 1;
  desc_t cst_desc_data = '0;
  logic [IJ2_NENG-1:0] disp_job_valid = '0;
  logic [IJ2_NENG-1:0] eng_job_ready = '1;
  logic [IJ2_NENG*IJ2_JOB_W-1:0] disp_job_data = '0;
  logic [IJ2_NENG-1:0] eng_res_valid = '0;
  logic [IJ2_NENG*IJ2_RES_W-1:0] eng_res_data = '0;
  logic [IJ2_NENG-1:0] disp_kill_valid = '0;
  logic [IJ2_NENG*IJ2_JOBID_W-1:0] disp_kill_id = '0;
  logic disp_ret_valid = 0;
  logic disp_ret_ready = 1;
  logic [IJ2_RET_W-1:0] disp_ret_data = '0;
  logic cs_reenc_valid = 0;
  logic cs_reenc_ready = 1;
  desc_t cs_reenc_data = '0;

  // memory write port
  logic [3:0] m_axi_awid = '0;
  logic [31:0] m_axi_awaddr = '0;
  logic [7:0] m_axi_awlen = '0;
  logic m_axi_awvalid = 0;
  logic m_axi_awready = 1;
  logic [127:0] m_axi_wdata = '0;
  logic [15:0] m_axi_wstrb = '0;
  logic m_axi_wlast = 0;
  logic m_axi_wvalid = 0;
  logic m_axi_wready = 1;

  // codestream output
  logic [63:0] cs_tdata = '0;
  logic [7:0] cs_tkeep = '0;
  logic cs_tlast = 0;
  logic [1:0] cs_tdest = '0;
  logic cs_tvalid = 0;
  logic cs_tready;

  ij2_tb_chk_retire u_retire (.*);
  ij2_tb_chk_codeword u_codeword (.*);

  ij2_tb_sink u_sink (
      .clk(clk),
      .rst_n(rst_n),
      .tdata(cs_tdata),
      .tkeep(cs_tkeep),
      .tlast(cs_tlast),
      .tdest(cs_tdest),
      .tvalid(cs_tvalid),
      .tready(cs_tready)
  );

  int failures = 0;

  function automatic desc_t block(int k);
    desc_t desc;
    desc = '0;
    desc[IJ2_DESC_KIND_LSB] = IJ2_KIND_BLOCK;
    desc[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W] = k;
    return desc;
  endfunction

  // Hold a pulse for one rising edge
  task automatic edge_step();
    @(posedge clk);
    #0.1;
  endtask

  task automatic take(desc_t desc);
    cst_desc_data = desc;
    cst_desc_valid = 1;
    edge_step();
    cst_desc_valid = 0;
  endtask

  task automatic dispatch(int engine, desc_t desc, int id);
    logic [IJ2_JOB_W-1:0] job;
    job = '0;
    job[IJ2_DESC_W-1:0] = desc;
    job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W] = id;
    disp_job_data[engine*IJ2_JOB_W+:IJ2_JOB_W] = job;
    disp_job_valid[engine] = 1;
    edge_step();
    disp_job_valid[engine] = 0;
  endtask

  task automatic finish_job(int engine, int id, int length, logic [31:0] crc);
    logic [IJ2_RES_W-1:0] result;
    result = '0;
    result[IJ2_RES_ID_LSB+:IJ2_JOBID_W] = id;
    result[IJ2_RES_STATUS_LSB+:2] = IJ2_ST_DONE;
    result[IJ2_RES_NPASS_LSB+:IJ2_RES_NPASS_W] = 1;
    result[IJ2_RES_LEN_LSB+:IJ2_RES_LEN_W] = length;
    result[IJ2_RES_CRC_LSB+:32] = crc;
    eng_res_data[engine*IJ2_RES_W+:IJ2_RES_W] = result;
    eng_res_valid[engine] = 1;
    edge_step();
    eng_res_valid[engine] = 0;
  endtask

  task automatic kill(int engine, int id);
    disp_kill_id[engine*IJ2_JOBID_W+:IJ2_JOBID_W] = id;
    disp_kill_valid[engine] = 1;
    edge_step();
    disp_kill_valid[engine] = 0;
  endtask

  task automatic retire(desc_t desc, int length, logic [31:0] crc);
    disp_ret_data = '0;
    disp_ret_data[IJ2_DESC_W-1:0] = desc;
    disp_ret_data[IJ2_RET_NPASS_LSB+:IJ2_RES_NPASS_W] = 1;
    disp_ret_data[IJ2_RET_LEN_LSB+:IJ2_RES_LEN_W] = length;
    disp_ret_data[IJ2_RET_CRC_LSB+:32] = crc;
    disp_ret_valid = 1;
    edge_step();
    disp_ret_valid = 0;
  endtask

  // Write one beat of codeword bytes as engine 0
  task automatic write_beat(logic [31:0] addr, byte unsigned bytes[16]);
    m_axi_awid = 4'(IJ2_CL_ENG0);
    m_axi_awaddr = addr;
    m_axi_awvalid = 1;
    m_axi_wvalid = 1;
    m_axi_wlast = 1;
    m_axi_wstrb = '1;
    foreach (bytes[i]) m_axi_wdata[8*i+:8] = bytes[i];
    edge_step();
    m_axi_awvalid = 0;
    m_axi_wvalid = 0;
  endtask

  // Send one transfer on the codestream output
  task automatic send(byte unsigned bytes[$]);
    for (int at = 0; at < bytes.size(); at += 8) begin
      cs_tvalid = 1;
      cs_tkeep = '0;
      cs_tdata = '0;
      for (int lane = 0; lane < 8 && at + lane < bytes.size(); lane++) begin
        cs_tkeep[lane] = 1;
        cs_tdata[8*lane+:8] = bytes[at+lane];
      end
      cs_tlast = at + 8 >= bytes.size();
      do edge_step(); while (!cs_tready);
    end
    cs_tvalid = 0;
    cs_tlast = 0;
  endtask

  // Require a case to raise exactly the expected number of errors
  task automatic expect_errors(string name, int errors_at_start, int wanted);
    repeat (2) edge_step();
    if (errors - errors_at_start != wanted) begin
      failures++;
      $display("CHECK FAIL %s: %0d errors, %0d expected", name, errors - errors_at_start, wanted);
    end else begin
      $display("check %s: %0d errors as expected", name, wanted);
    end
  endtask

  // A tile-part of one 64 x 40 tile and one layer, with the given Psot
  function automatic void tilepart(output byte unsigned bytes[$], input int unsigned psot);
    bytes = {8'hFF, 8'h4F, 8'hFF, 8'h51, 8'h00, 8'h29, 8'h00, 8'h00};
    bytes = {bytes, 8'h00, 8'h00, 8'h00, 8'h40, 8'h00, 8'h00, 8'h00, 8'h28};
    bytes = {bytes, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    bytes = {bytes, 8'h00, 8'h00, 8'h01, 8'h00, 8'h00, 8'h00, 8'h01, 8'h00};
    bytes = {bytes, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00, 8'h00};
    bytes = {bytes, 8'h00, 8'h01, 8'h0B, 8'h01, 8'h01};
    bytes = {bytes, 8'hFF, 8'h52, 8'h00, 8'h0C, 8'h00, 8'h00, 8'h00, 8'h01, 8'h00, 8'h05, 8'h04, 8'h04,
             8'h00, 8'h01};
    bytes = {bytes, 8'hFF, 8'h90, 8'h00, 8'h0A, 8'h00, 8'h00, 8'(psot >> 24), 8'(psot >> 16), 8'(psot >> 8),
             8'(psot), 8'h00, 8'h01, 8'hFF, 8'h93};
    while (bytes.size() < 200) bytes.push_back(8'h00);
    bytes = {bytes, 8'hFF, 8'hD9};
  endfunction

  initial begin
    int errors_at_start;
    desc_t first;
    desc_t second;
    byte unsigned beat[16];
    byte unsigned stream[$];
    logic [31:0] crc;
    first = block(1);
    second = block(2);
    u_sink.busy_pct = 0;
    if (!$value$plusargs("OUT=%s", u_sink.out_dir)) u_sink.out_dir = ".";
    map_slot_base = 32'h0100_0000;
    map_slot_log2 = 21;
    map_cw_off = 32'h4_0000;
    map_cw_log2 = 14;
    repeat (3) edge_step();
    rst_n = 1;
    repeat (3) edge_step();

    // Retire in order: no error
    errors_at_start = errors;
    take(first);
    take(second);
    dispatch(0, first, 1);
    dispatch(1, second, 2);
    finish_job(0, 1, 0, 32'h0);
    finish_job(1, 2, 0, 32'h0);
    retire(first, 0, 32'h0);
    retire(second, 0, 32'h0);
    expect_errors("retire in order", errors_at_start, 0);

    // Retire out of order, then once more
    errors_at_start = errors;
    take(first);
    take(second);
    retire(second, 0, 32'h0);
    expect_errors("retire out of order", errors_at_start, 1);
    errors_at_start = errors;
    u_retire.clear();
    take(first);
    retire(first, 0, 32'h0);
    retire(first, 0, 32'h0);
    expect_errors("retire twice", errors_at_start, 1);

    // A killed job's late result is dropped, a result from an engine without the job is not
    errors_at_start = errors;
    u_retire.clear();
    take(first);
    dispatch(2, first, 4);
    kill(2, 4);
    repeat (5) edge_step();
    finish_job(2, 4, 0, 32'h0);
    expect_errors("late result after a kill", errors_at_start, 0);
    errors_at_start = errors;
    finish_job(3, 4, 0, 32'h0);
    expect_errors("result without a job", errors_at_start, 1);

    // Codeword with a byte above 0x8F after 0xFF, CRC as written
    errors_at_start = errors;
    u_retire.clear();
    foreach (beat[i]) beat[i] = 8'(i);
    beat[4] = 8'hFF;
    beat[5] = 8'h90;
    crc = 32'hFFFF_FFFF;
    foreach (beat[i]) crc = crc32_byte(crc, beat[i]);
    take(first);
    dispatch(0, first, 3);
    write_beat(map_slot_base + map_cw_off + (32'd1 << map_cw_log2), beat);
    finish_job(0, 3, 16, ~crc);
    expect_errors("stuffing", errors_at_start, 1);

    // Tile-parts against a budget of 64 * 40 * 16 / 2048 = 20 bytes
    map_layer_rate[0] = 16;
    errors_at_start = errors;
    frame_rates[0].push_back('{rate: map_layer_rate});
    tilepart(stream, 20);
    send(stream);
    expect_errors("budget met", errors_at_start, 0);
    errors_at_start = errors;
    frame_rates[0].push_back('{rate: map_layer_rate});
    tilepart(stream, 21);
    send(stream);
    expect_errors("budget exceeded", errors_at_start, 1);

    if (failures == 0) $display("TB RESULT: PASS");
    else $display("TB RESULT: FAIL (%0d checks)", failures);
    $finish;
  end
endmodule
