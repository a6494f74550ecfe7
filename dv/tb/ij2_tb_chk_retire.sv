// Dispatch and retirement checker on the ij2_disp ports

module ij2_tb_chk_retire
  import ij2_tb_pkg::*;
(
    input logic                              clk,
    input logic                              rst_n,
    input logic                              cst_desc_valid,
    input logic                              cst_desc_ready,
    input logic [           IJ2_DESC_W-1:0] cst_desc_data,
    input logic [             IJ2_NENG-1:0] disp_job_valid,
    input logic [             IJ2_NENG-1:0] eng_job_ready,
    input logic [  IJ2_NENG*IJ2_JOB_W-1:0] disp_job_data,
    input logic [             IJ2_NENG-1:0] eng_res_valid,
    input logic [  IJ2_NENG*IJ2_RES_W-1:0] eng_res_data,
    input logic [             IJ2_NENG-1:0] disp_kill_valid,
    input logic [IJ2_NENG*IJ2_JOBID_W-1:0] disp_kill_id,
    input logic                              disp_ret_valid,
    input logic                              disp_ret_ready,
    input logic [            IJ2_RET_W-1:0] disp_ret_data,
    input logic                              cs_reenc_valid,
    input logic                              cs_reenc_ready,
    input logic [           IJ2_DESC_W-1:0] cs_reenc_data
);
  typedef logic [IJ2_DESC_W-1:0] desc_t;

  desc_t queued[$];
  desc_t reencode[$];
  int owner[IJ2_ROB_DEPTH];
  desc_t job_desc[IJ2_ROB_DEPTH];
  bit job_done[IJ2_ROB_DEPTH];
  bit killed[IJ2_NENG][IJ2_ROB_DEPTH];
  logic [IJ2_RES_W-1:0] job_result[IJ2_ROB_DEPTH];

  // statistics
  int accepted = 0;
  int dispatched = 0;
  int retried = 0;
  int retired = 0;
  int zero_retired = 0;

  function automatic bit flagged(desc_t desc);
    return desc[IJ2_DESC_WRERR_LSB] || desc[IJ2_DESC_OMIT_LSB];
  endfunction

  function automatic string name(desc_t desc);
    if (desc[IJ2_DESC_KIND_LSB] == IJ2_KIND_EOT)
      return $sformatf("end of tile %0d band %0d", desc[IJ2_DESC_TILE_LSB+:IJ2_TILE_IDX_W],
                       desc[IJ2_DESC_BAND_LSB+:2]);
    return $sformatf("band %0d tile %0d block %0d", desc[IJ2_DESC_BAND_LSB+:2],
                     desc[IJ2_DESC_TILE_LSB+:IJ2_TILE_IDX_W], desc[IJ2_DESC_BLK_LSB+:IJ2_DESC_BLK_W]);
  endfunction

  function automatic bit waiting(desc_t desc);
    foreach (queued[i]) if (queued[i] == desc) return 1;
    foreach (reencode[i]) if (reencode[i] == desc) return 1;
    return 0;
  endfunction

  function void clear();
    queued.delete();
    reencode.delete();
    foreach (owner[i]) begin
      owner[i] = -1;
      job_done[i] = 0;
    end
    foreach (killed[engine, id]) killed[engine][id] = 0;
  endfunction

  initial clear();

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n || !armed) begin
      clear();
    end else begin
      // Record descriptors and re-encode requests in arrival order
      if (cst_desc_valid && cst_desc_ready) begin
        queued.push_back(cst_desc_data);
        accepted++;
      end
      if (cs_reenc_valid && cs_reenc_ready) reencode.push_back(cs_reenc_data);

      // Results and kills release the job's engine
      for (int engine = 0; engine < IJ2_NENG; engine++) begin
        if (eng_res_valid[engine]) begin
          int id;
          id = eng_res_data[engine*IJ2_RES_W+IJ2_RES_ID_LSB+:IJ2_JOBID_W];

          // A result of a job this engine was told to abandon may still arrive; the dispatcher
          // must drop it, so it neither releases nor completes the job
          if (owner[id] != engine && killed[engine][id]) begin
            note("retire", $sformatf("late result of killed job %0d from engine %0d", id, engine));
            killed[engine][id] = 0;
          end else begin
            if (owner[id] != engine)
              fail("retire", $sformatf("engine %0d reports job %0d held by %0d", engine, id, owner[id]));
            owner[id] = -1;
            job_result[id] = eng_res_data[engine*IJ2_RES_W+:IJ2_RES_W];
            job_done[id] = eng_res_data[engine*IJ2_RES_W+IJ2_RES_STATUS_LSB+:2] == IJ2_ST_DONE;
          end
        end
        if (disp_kill_valid[engine]) begin
          int id;
          id = disp_kill_id[engine*IJ2_JOBID_W+:IJ2_JOBID_W];
          if (owner[id] != engine)
            fail("retire", $sformatf("kill of job %0d on engine %0d, held by %0d", id, engine, owner[id]));
          owner[id] = -1;
          killed[engine][id] = 1;
        end
      end

      // A job runs on one engine at a time and only while it waits to retire
      for (int engine = 0; engine < IJ2_NENG; engine++) begin
        if (disp_job_valid[engine] && eng_job_ready[engine]) begin
          logic [IJ2_JOB_W-1:0] job;
          int id;
          job = disp_job_data[engine*IJ2_JOB_W+:IJ2_JOB_W];
          id = job[IJ2_JOB_ID_LSB+:IJ2_JOBID_W];
          if (owner[id] != -1)
            fail("retire", $sformatf("job %0d sent to engine %0d while engine %0d holds it", id, engine,
                                     owner[id]));
          if (!waiting(job[IJ2_DESC_W-1:0]))
            fail("retire", {"dispatch of a descriptor that is not waiting: ", name(job[IJ2_DESC_W-1:0])});
          if (job[IJ2_DESC_KIND_LSB] == IJ2_KIND_EOT || flagged(job[IJ2_DESC_W-1:0]))
            fail("retire", {"dispatch of a token or flagged block: ", name(job[IJ2_DESC_W-1:0])});
          owner[id] = engine;
          killed[engine][id] = 0;
          job_desc[id] = job[IJ2_DESC_W-1:0];
          job_done[id] = 0;
          if (job[IJ2_JOB_TRY_LSB+:2] == 0) dispatched++;
          else retried++;
        end
      end

      // Retirement follows arrival order; a re-encode may come between
      if (disp_ret_valid && disp_ret_ready) begin
        desc_t desc;
        bit zero;
        desc = disp_ret_data[IJ2_DESC_W-1:0];
        zero = disp_ret_data[IJ2_RET_ZERO_LSB];
        retired++;
        if (zero) zero_retired++;
        if (queued.size() != 0 && queued[0] == desc) begin
          void'(queued.pop_front());
        end else begin
          int found;
          found = -1;
          foreach (reencode[i]) if (found < 0 && reencode[i] == desc) found = i;
          if (found >= 0) reencode.delete(found);
          else if (queued.size() == 0) fail("retire", {"retirement with nothing waiting: ", name(desc)});
          else fail("retire", {"retired out of order: ", name(desc), ", expected ", name(queued[0])});
        end
        if (desc[IJ2_DESC_KIND_LSB] == IJ2_KIND_BLOCK) begin
          if (flagged(desc) && !zero) fail("retire", {"flagged block retired with passes: ", name(desc)});
          for (int id = 0; id < IJ2_ROB_DEPTH; id++) begin
            if (owner[id] != -1 && job_desc[id] == desc)
              fail("retire", {"retired while an engine still holds it: ", name(desc)});
            if (job_done[id] && job_desc[id] == desc && !zero) begin
              if (disp_ret_data[IJ2_RET_NPASS_LSB+:IJ2_RES_NPASS_W] != job_result[id][IJ2_RES_NPASS_LSB+:IJ2_RES_NPASS_W]
                  || disp_ret_data[IJ2_RET_LEN_LSB+:IJ2_RES_LEN_W] != job_result[id][IJ2_RES_LEN_LSB+:IJ2_RES_LEN_W]
                  || disp_ret_data[IJ2_RET_CRC_LSB+:32] != job_result[id][IJ2_RES_CRC_LSB+:32])
                fail("retire", {"retired outcome differs from the engine result: ", name(desc)});
              job_done[id] = 0;
            end
          end
        end
      end
    end
  end

  // Call at the end of a run that drained
  function void final_check();
    if (queued.size() != 0)
      fail("retire", $sformatf("%0d descriptors never retired, first %s", queued.size(), name(queued[0])));
    if (reencode.size() != 0) fail("retire", $sformatf("%0d re-encodes never retired", reencode.size()));
    note("retire", $sformatf("%0d descriptors, %0d dispatches, %0d retries, %0d retired (%0d with zero passes)",
                             accepted, dispatched, retried, retired, zero_retired));
  endfunction
endmodule
