module tb_regs_model
  import anp_pkg::*;
  import tb_regs_pkg::*;
#(
    parameter int NUM_LANES       = NUM_LANES_DEF,
    parameter bit SOFT_OUTPUT     = SOFT_OUTPUT_DEF,
    parameter bit QAM256          = QAM256_DEF,
    parameter bit QAM1024         = QAM1024_DEF,
    parameter int LAYERS_MAX      = LAYERS_MAX_DEF,
    parameter bit PRIOR_INPUT     = PRIOR_INPUT_DEF,
    parameter int KMAX            = KMAX_DEF,
    parameter int LLR_W           = LLR_W_DEF,
    parameter int GROUPS_PER_BANK = GROUPS_PER_BANK_DEF
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        check_enable,
    input  logic        [         11:0] paddr,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic        [         31:0] pwdata,
    input  logic        [          3:0] pstrb,
    input  logic        [         31:0] prdata,
    input  logic                        pready,
    input  logic                        pslverr,
    input  logic                        regs_ingest_enable,
    input  logic                        regs_rot_enable,
    input  cfg_t                        regs_ingest_cfg,
    input  logic        [ JOB_ID_W-1:0] regs_ingest_job_id,
    input  pulses_t                     pulses,
    input  bank_state_e [NUM_BANKS-1:0] store_regs_bank_state,
    input  logic                        irq,
    output int                          errors
);

  // model state
  logic              reset_done;
  logic              enable;
  logic              configured;
  logic              armed;
  cfg_words_t        shadow;
  cfg_words_t        pending;
  cfg_words_t        active;
  logic        [7:0] job_id;
  logic        [7:0] last_job_id;
  logic              started;
  logic        [7:0] last_slot;
  logic        [7:0] irq_status;
  logic        [7:0] irq_enable;
  reasons_t          commit_err;
  stat_entry_t       fifo             [$];

  // event counts for the coverage summary
  int                commits_accepted;
  int                commits_refused;
  int                commits_at_start;
  int                jobs_started;
  int                cfg_taken;
  int                stats_pushed;
  int                stats_dropped;
  int                push_pop_full;
  int                w1c_lost;
  int                commits_q1024;
  int                commits_wide;
  int                commits_prior;
  int                prior_frames;
  int                reads_checked;
  int                writes_done;
  int                errors_signalled;

  initial errors = 0;

  function automatic logic [31:0] read_value(logic [11:0] address);
    logic [31:0] value;
    value = '0;
    case (address)
      ADDR_ID: value = ID_VALUE;
      ADDR_BUILD: value = build_word(NUM_LANES, SOFT_OUTPUT, QAM256, LLR_W, KMAX, GROUPS_PER_BANK);
      ADDR_CTRL: value[0] = enable;
      ADDR_STATUS: begin
        value[0]   = armed;
        value[1]   = configured;
        value[3:2] = store_regs_bank_state[0];
        value[5:4] = store_regs_bank_state[1];
        value[6]   = (fifo.size() > 0);
      end
      ADDR_IRQ_STATUS: value[7:0] = irq_status;
      ADDR_IRQ_ENABLE: value[7:0] = irq_enable;
      ADDR_COMMIT_ERR: value[10:0] = commit_err;
      ADDR_JOB_INFO: begin
        value[7:0] = last_job_id;
        value[8] = started;
        value[23:16] = last_slot;
      end
      ADDR_CFG0: value = shadow.cfg0;
      ADDR_CFG1: value = shadow.cfg1;
      ADDR_CFG2: value = shadow.cfg2;
      ADDR_CFG3: value = shadow.cfg3;
      ADDR_CFG4: value = shadow.cfg4;
      ADDR_BUILD1: value = build1_word(QAM1024, LAYERS_MAX, PRIOR_INPUT);
      ADDR_STAT_JOB: begin
        if (fifo.size() > 0) begin
          value[7:0] = fifo[0].job_id;
          value[8]   = 1'b1;
        end
      end
      ADDR_STAT_CLIP: if (fifo.size() > 0) value = 32'(fifo[0].clip & clip_mask(LAYERS_MAX));
      ADDR_STAT_SAT: if (fifo.size() > 0) value[23:0] = fifo[0].sat;
      default: value = '0;
    endcase
    return value;
  endfunction

  function automatic bit is_mapped(logic [11:0] address);
    for (int index = 0; index < NUM_MAPPED; index++) begin
      if (MAPPED[index] == address) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic mismatch(string what, logic [63:0] seen, logic [63:0] expected);
    $error("%0t model: %s is %0h, expected %0h", $time, what, seen, expected);
    errors++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_done <= 1'b0;
      enable <= 1'b0;
      configured <= 1'b0;
      armed <= 1'b0;
      shadow <= '0;
      pending <= '0;
      active <= '0;
      job_id <= '0;
      last_job_id <= '0;
      started <= 1'b0;
      last_slot <= '0;
      irq_status <= '0;
      irq_enable <= '0;
      commit_err <= '0;
      fifo.delete();
    end else begin
      automatic logic access = psel && penable && reset_done;
      automatic logic write_access = access && pwrite;
      automatic logic [31:0] mask = byte_mask(pstrb);
      automatic logic [7:0] set_bits = '0;
      automatic logic [7:0] clear_bits = '0;
      automatic logic next_armed = armed;
      automatic cfg_words_t next_pending = pending;
      automatic cfg_words_t next_active = active;
      automatic cfg_words_t next_shadow = shadow;
      automatic logic [31:0] expected_read;

      // outputs
      if (check_enable) begin
        if (psel && penable && pready != reset_done)
          mismatch("pready", 64'(pready), 64'(reset_done));
        if (access) begin
          if (pslverr != !is_mapped(paddr))
            mismatch("pslverr", 64'(pslverr), 64'(!is_mapped(paddr)));
          if (!pwrite) begin
            expected_read = read_value(paddr);
            reads_checked++;
            if (paddr == ADDR_STAT_JOB && fifo.size() == 0) begin
              if (prdata[8] !== 1'b0 || $isunknown(prdata))
                mismatch("STAT_JOB", 64'(prdata), 64'(0));
            end else if ((paddr == ADDR_STAT_CLIP || paddr == ADDR_STAT_SAT) && fifo.size() == 0) begin
              if ($isunknown(prdata)) mismatch("empty count", 64'(prdata), 64'(0));
            end else if (prdata !== expected_read) begin
              $error("%0t model: read of %03h gave %08h, expected %08h", $time, paddr, prdata,
                     expected_read);
              errors++;
            end
          end
        end
        if (irq !== |(irq_status & irq_enable))
          mismatch("irq", 64'(irq), 64'(|(irq_status & irq_enable)));
        if (regs_ingest_enable !== (enable && configured)) begin
          mismatch("regs_ingest_enable", 64'(regs_ingest_enable), 64'(enable && configured));
        end
        if (regs_rot_enable !== enable)
          mismatch("regs_rot_enable", 64'(regs_rot_enable), 64'(enable));
        if (regs_ingest_cfg !== words_to_cfg(armed ? pending : active, QAM1024, LAYERS_MAX,
                                             PRIOR_INPUT)) begin
          $error("%0t model: regs_ingest_cfg is %0h, expected %0h", $time, regs_ingest_cfg,
                 words_to_cfg(armed ? pending : active, QAM1024, LAYERS_MAX, PRIOR_INPUT));
          errors++;
        end
        if (regs_ingest_job_id !== job_id)
          mismatch("regs_ingest_job_id", 64'(regs_ingest_job_id), 64'(job_id));
      end

      // job start takes the pending set as it was before a commit in the same cycle
      if (pulses.job_start) begin
        jobs_started++;
        if (armed) begin
          next_active = pending;
          next_armed  = 1'b0;
          set_bits |= IRQ_CFG_TAKEN;
          cfg_taken++;
        end
        last_job_id <= job_id;
        started <= 1'b1;
        last_slot <= pulses.slot;
        job_id <= job_id + 8'd1;
      end

      // register writes
      if (write_access) begin
        writes_done++;
        case (paddr)
          ADDR_CTRL: begin
            if (pstrb[0]) begin
              enable <= pwdata[0];
              if (pwdata[1]) begin
                automatic reasons_t reasons;
                reasons = commit_reasons(shadow, KMAX, QAM256, QAM1024, SOFT_OUTPUT, LLR_W,
                                         GROUPS_PER_BANK, LAYERS_MAX, PRIOR_INPUT);
                if (pulses.job_start) commits_at_start++;
                if (shadow.cfg3 != '0) commits_q1024++;
                if (shadow.cfg0[3:0] > 4'd4 && reasons == '0) commits_wide++;
                if (shadow.cfg3[CFG3_PRIOR_EN] && reasons == '0) commits_prior++;
                if (reasons != '0) begin
                  commits_refused++;
                  commit_err <= reasons;
                  set_bits |= IRQ_COMMIT_ERR;
                end else begin
                  commits_accepted++;
                  next_pending = shadow;
                  next_armed   = 1'b1;
                  configured <= 1'b1;
                end
              end
            end
          end
          ADDR_IRQ_STATUS: clear_bits = pwdata[7:0] & mask[7:0];
          ADDR_IRQ_ENABLE: irq_enable <= (irq_enable & ~mask[7:0]) | (pwdata[7:0] & mask[7:0]);
          ADDR_CFG0: next_shadow.cfg0 = ((shadow.cfg0 & ~mask) | (pwdata & mask)) & CFG0_BITS;
          ADDR_CFG1: next_shadow.cfg1 = ((shadow.cfg1 & ~mask) | (pwdata & mask)) & CFG1_BITS;
          ADDR_CFG2: next_shadow.cfg2 = ((shadow.cfg2 & ~mask) | (pwdata & mask)) & CFG2_BITS;
          ADDR_CFG3: next_shadow.cfg3 = ((shadow.cfg3 & ~mask) | (pwdata & mask)) & CFG3_BITS;
          ADDR_CFG4: next_shadow.cfg4 = ((shadow.cfg4 & ~mask) | (pwdata & mask)) & CFG4_BITS;
          default: ;
        endcase
      end

      // statistics, the pop goes first so a full fifo takes the push
      if (write_access && paddr == ADDR_STAT_POP && fifo.size() > 0) begin
        if (pulses.stat_valid && fifo.size() == STATS_DEPTH) push_pop_full++;
        void'(fifo.pop_front());
      end
      if (pulses.stat_valid) begin
        set_bits |= IRQ_JOB_DONE;
        if (fifo.size() < STATS_DEPTH) begin
          fifo.push_back('{job_id: pulses.stat_job_id, clip: pulses.stat_clip,
                         sat: pulses.stat_sat});
          stats_pushed++;
        end else begin
          set_bits |= IRQ_STATS_OVF;
          stats_dropped++;
        end
      end

      // sticky status
      if (pulses.chan_frame) set_bits |= IRQ_CHAN_FRAME;
      if (pulses.samp_frame) set_bits |= IRQ_SAMP_FRAME;
      if (pulses.job_skip) set_bits |= IRQ_JOB_SKIPPED;

      // without the option there is no prior stream, so PRIOR_FRAME never sets
      if (pulses.prior_err && PRIOR_INPUT) begin
        set_bits |= IRQ_PRIOR_FRAME;
        prior_frames++;
      end
      if ((clear_bits & set_bits) != '0) w1c_lost++;
      if (set_bits != '0) errors_signalled++;
      irq_status <= (irq_status & ~clear_bits) | set_bits;

      armed <= next_armed;
      pending <= next_pending;
      active <= next_active;
      shadow <= next_shadow;
      if (!reset_done) reset_done <= 1'b1;
    end
  end

endmodule
