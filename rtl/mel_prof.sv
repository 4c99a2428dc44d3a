module mel_prof
  import mel_pkg::*;
#(
    parameter mel_cfg_t CFG = MEL_CFG_DEFAULT,
    parameter type profw_t = mel_profw_t,
    parameter type acq_t = mel_prof_acq_t
) (
    input  logic                              clk,
    input  logic                              rst_n,
    // staging and commit
    input  logic                              profw_valid,
    input  profw_t                            profw,
    input  logic                              commit_valid,
    input  logic             [MEL_SLOT_W-1:0] commit_slot,
    output mel_prof_status_t                  status      [MEL_NUM_SLOTS],
    output mel_prof_params_t                  staging     [MEL_NUM_SLOTS],
    // admission lookup, answered in the same cycle
    input  logic                              acq_valid,
    input  logic             [MEL_SLOT_W-1:0] acq_slot,
    output acq_t                              acq,
    // release at retirement
    input  logic                              rel_valid,
    input  logic             [ MEL_BUF_W-1:0] rel_buf,
    // parameters by buffer
    output mel_prof_params_t                  params      [ MEL_NUM_BUFS],
    // quadratic table segment read, one cycle latency
    input  logic                              tbl_rd_valid,
    input  logic             [ MEL_BUF_W-1:0] tbl_rd_buf,
    input  logic             [           5:0] tbl_rd_seg,
    output logic             [          95:0] tbl_rd_data
);

  localparam int unsigned Slots = MEL_NUM_SLOTS;
  localparam int unsigned Bufs = MEL_NUM_BUFS;
  localparam int unsigned PerSlot = MEL_BUFS_PER_SLOT;
  localparam int unsigned RoleW = $clog2(PerSlot);
  localparam int unsigned CountW = $clog2(CFG.num_jobs + 1);
  localparam int unsigned TableWords = 3 * MEL_QUAD_SEGMENTS;
  localparam int unsigned TableAddrW = MEL_BUF_W + 6;

  typedef logic [RoleW-1:0] role_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [MEL_VER_W-1:0] version_t;

  function automatic logic [MEL_BUF_W-1:0] buf_of(input int slot, input role_t role);
    return MEL_BUF_W'(slot * PerSlot) + MEL_BUF_W'(role);
  endfunction

  // buffer roles per slot
  role_t                        current    [Slots];
  role_t                        old        [Slots];
  role_t                        pending    [Slots];
  role_t                        stage      [Slots];
  logic             [Slots-1:0] old_valid;
  logic             [Slots-1:0] pend_valid;
  version_t                     version    [Slots];
  logic             [      3:0] superseded [Slots];
  count_t                       count      [ Bufs];
  mel_prof_params_t             params_q   [ Bufs];

  // slot events
  logic             [Slots-1:0] commit_hit;
  logic             [Slots-1:0] retire;
  logic             [Slots-1:0] committed;
  role_t                        free_role  [Slots];
  logic             [Slots-1:0] free_found;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic [PerSlot-1:0] busy;
      committed[s] = version[s] != '0;
      commit_hit[s] = commit_valid && commit_slot == MEL_SLOT_W'(s);
      retire[s] = pend_valid[s] && !commit_hit[s] &&
          (!old_valid[s] || count[buf_of(s, old[s])] == '0);

      busy = '0;
      busy[stage[s]] = 1'b1;
      if (committed[s]) begin
        busy[current[s]] = 1'b1;
      end
      if (old_valid[s]) begin
        busy[old[s]] = 1'b1;
      end
      if (pend_valid[s]) begin
        busy[pending[s]] = 1'b1;
      end
      free_role[s]  = '0;
      free_found[s] = 1'b0;
      for (int b = PerSlot - 1; b >= 0; b--) begin
        if (!busy[b]) begin
          free_role[s]  = role_t'(b);
          free_found[s] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < Slots; s++) begin
        current[s]    <= '0;
        old[s]        <= '0;
        pending[s]    <= '0;
        stage[s]      <= '0;
        version[s]    <= '0;
        superseded[s] <= '0;
      end
      old_valid  <= '0;
      pend_valid <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        // commit, superseding a pending one
        if (commit_hit[s]) begin
          pending[s]    <= stage[s];
          pend_valid[s] <= 1'b1;
          if (pend_valid[s]) begin
            stage[s] <= pending[s];
            if (superseded[s] != '1) begin
              superseded[s] <= superseded[s] + 1'b1;
            end
          end else begin
            stage[s] <= free_role[s];
          end
        end

        // retire once the old buffer has drained
        if (retire[s]) begin
          current[s]    <= pending[s];
          pend_valid[s] <= 1'b0;
          old[s]        <= current[s];
          old_valid[s]  <= committed[s];
          version[s]    <= (version[s] == '1) ? version_t'(1) : version[s] + 1'b1;
        end
      end
    end
  end

  // admission lookup
  logic [MEL_BUF_W-1:0] acq_buf;
  logic                 acq_take;

  assign acq_buf  = buf_of(int'(acq_slot), current[acq_slot]);
  assign acq_take = acq_valid && committed[acq_slot];

  always_comb begin
    acq           = '0;
    acq.committed = committed[acq_slot];
    acq.buf_idx   = acq_buf;
    acq.version   = version[acq_slot];
    acq.params    = params_q[acq_buf];
  end

  // reference counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Bufs; b++) begin
        count[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Bufs; b++) begin
        count[b] <= count[b] + count_t'(acq_take && acq_buf == MEL_BUF_W'(b))
            - count_t'(rel_valid && rel_buf == MEL_BUF_W'(b));
      end
    end
  end

  // staging writes
  logic [MEL_BUF_W-1:0] write_buf;
  logic                 param0_write;
  logic                 eps_write;
  logic                 table_write;
  logic [          5:0] table_seg;
  logic [          1:0] table_coef;
  logic [          8:0] seg_times_three;

  assign write_buf = buf_of(int'(profw.slot), stage[profw.slot]);
  assign param0_write = profw_valid && profw.kind == MEL_PROFW_PARAM0;
  assign eps_write = profw_valid && profw.kind == MEL_PROFW_EPS;
  assign table_write     = profw_valid && profw.kind == MEL_PROFW_TABLE
      && 32'(profw.index) < TableWords;

  // word / 3 by a multiply with 171 / 512, exact for every 8-bit word index
  assign table_seg = 6'((17'(profw.index) * 17'd171) >> 9);
  assign seg_times_three = 9'(table_seg) * 9'd3;
  assign table_coef = 2'(9'(profw.index) - seg_times_three);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < Bufs; b++) begin
        params_q[b] <= '0;
      end
    end else begin
      for (int b = 0; b < Bufs; b++) begin
        if (param0_write && write_buf == MEL_BUF_W'(b)) begin
          params_q[b].dim128   <= profw.data[0];
          params_q[b].fmap     <= mel_fmap_e'(profw.data[3:2]);
          params_q[b].gating   <= mel_gate_e'(profw.data[5:4]);
          params_q[b].norm_en  <= profw.data[6];
          params_q[b].round_tz <= profw.data[7];
          params_q[b].fp8_in   <= profw.data[8];
          params_q[b].fp8_out  <= profw.data[9];
        end
        if (eps_write && write_buf == MEL_BUF_W'(b)) begin
          params_q[b].eps <= profw.data;
        end
      end
    end
  end

  // quadratic tables, one ram per coefficient so that a word write needs no mask
  for (genvar c = 0; c < 3; c++) begin : g_table
    mel_ram_1r1w #(
        .WIDTH(32),
        .DEPTH(Bufs * MEL_QUAD_SEGMENTS)
    ) u_ram (
        .clk    (clk),
        .wr_en  (table_write && table_coef == 2'(c)),
        .wr_addr(TableAddrW'({write_buf, table_seg})),
        .wr_data(profw.data),
        .rd_en  (tbl_rd_valid),
        .rd_addr(TableAddrW'({tbl_rd_buf, tbl_rd_seg})),
        .rd_data(tbl_rd_data[32*c+:32])
    );
  end

  // outputs
  assign params = params_q;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      count_t old_count;
      old_count = old_valid[s] ? count[buf_of(s, old[s])] : '0;
      status[s].version = version[s];
      status[s].committed = committed[s];
      status[s].pending = pend_valid[s];
      status[s].superseded = superseded[s];
      status[s].old_count = (32'(old_count) > 255) ? 8'hFF : 8'(old_count);
      staging[s] = params_q[buf_of(s, stage[s])];
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // rst_n also gates the assertions, which is no logic
  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_valid |-> count[rel_buf] != '0)
  else $error("mel_prof: release of buffer %0d with no reference", rel_buf);

  a_acq_room :
  assert property (@(posedge clk) disable iff (!rst_n) acq_take |-> count[acq_buf] != '1)
  else $error("mel_prof: reference count of buffer %0d overflows", acq_buf);

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    a_free_exists :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_hit[s] && !pend_valid[s] |-> free_found[s])
    else $error("mel_prof: slot %0d has no free buffer for staging", s);

    a_roles_distinct :
    assert property (@(posedge clk) disable iff (!rst_n)
        (!committed[s] || current[s] != stage[s])
        and (!pend_valid[s] || (pending[s] != stage[s] && (!committed[s] || pending[s] != current[s])))
        and (!old_valid[s] || (old[s] != stage[s] && old[s] != current[s]
                               && (!pend_valid[s] || old[s] != pending[s]))))
    else $error("mel_prof: slot %0d has two roles on one buffer", s);

    a_unheld_roles :
    assert property (@(posedge clk) disable iff (!rst_n) count[buf_of(
        s, stage[s]
    )] == '0 && (!pend_valid[s] || count[buf_of(
        s, pending[s]
    )] == '0))
    else $error("mel_prof: slot %0d staging or pending buffer is referenced", s);

    a_old_needs_current :
    assert property (@(posedge clk) disable iff (!rst_n) old_valid[s] |-> committed[s])
    else $error("mel_prof: slot %0d has an old buffer but no current one", s);

    a_retire_prompt :
    assert property (@(posedge clk) disable iff (!rst_n) retire[s] |=> !pend_valid[s])
    else $error("mel_prof: slot %0d pending commit did not retire", s);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
