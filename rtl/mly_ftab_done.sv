// Flow table completion. An entry arrives here once all beats of its current reads or all
// responses of its writes are in. The first stage reads the way summaries and keys, the second
// decides, and the third acts: answer, free, issue the next reads or the record write.
module mly_ftab_done
  import mly_pkg::*;
  import mly_ftab_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    // Entries whose current phase finished
    input  logic                      i_ev_valid,
    output logic                      o_ev_ready,
    input  ft_idx_t                   i_ev_idx,
    input  logic                      i_ev_place_bad,
    input  logic                      i_ev_cap,
    // Stages holding an entry that may send a write job
    output logic       [         1:0] o_reserved,
    // Tracking entries
    /* verilator lint_off UNUSEDSIGNAL */
    // Each reader looks at some of the entry flags
    input  ft_state_t                 i_state,
    /* verilator lint_on UNUSEDSIGNAL */
    // Entry register file and RAM writes
    input  ft_wr_t                    i_wr,
    // Actions
    output logic                      o_rsp_valid,
    input  logic                      i_rsp_grant,
    output ftab_rsp_t                 o_rsp,
    output logic       [         1:0] o_ar_valid,
    output logic       [         1:0] o_ar_held,
    input  logic       [         1:0] i_ar_ready,
    output axi_a_t     [         1:0] o_ar,
    output logic       [         1:0] o_job_valid,
    output logic       [         1:0] o_job_held,
    input  logic       [         1:0] i_job_ready,
    output wr_job_t    [         1:0] o_job,
    output logic                      o_hint_valid,
    input  logic                      i_hint_ready,
    output hint_upd_t                 o_hint,
    output logic                      o_bad_valid,
    output bucket_t                   o_bad_bucket,
    output bad_upd_t                  o_bad,
    // A lookup beside the finished write-back, and a lookup whose reads wait for that write-back
    output logic                      o_dep_resolve,
    output table_idx_t                o_dep_idx,
    output logic                      o_dep_hit,
    output logic                      o_wait,
    output ft_idx_t                   o_wait_idx,
    // Memory error of the finished phase, valid when it fires
    output logic                      o_merr_valid,
    output flow_id_t                  o_merr_flow,
    output logic       [         1:0] o_merr_port,
    output logic                      o_merr_write,
    // Entry updates, valid in the cycle the action fires
    output logic                      o_free,
    output ft_idx_t                   o_free_idx,
    output logic                      o_free_init,
    output logic                      o_rd_set,
    output ft_idx_t                   o_rd_idx,
    output logic       [         1:0] o_rd_pend,
    output logic                      o_rd_round2,
    output logic                      o_wr_set,
    output ft_idx_t                   o_wr_idx,
    output logic       [         1:0] o_wr_pend,
    output logic                      o_wr_place_bad,
    output logic                      o_cnt_insert,
    output logic                      o_cnt_rd_err,
    output logic                      o_cnt_wr_err
);

  // Stage registers
  logic c1_valid_r;
  ft_idx_t c1_idx_r;
  logic c1_place_bad_r;
  logic c2_valid_r;
  logic c2_second_r;
  ft_act_t act_r;
  ft_act_t act;

  logic c1_move;
  logic c2_done;
  logic others_ok;
  logic rsp_need;
  logic fire;

  // Stage 0 takes an entry from the completion queue, and the reads for stage 1 are addressed
  // from its registers
  logic c0_valid_r;
  logic c0_place_bad_r;
  logic c1_load;

  way_sum_t [TAB_WAYS-1:0] sum;
  flow_key_t key_rdata;
  logic [RTIME_W-1:0] seen_rdata;
  wr_state_t wr_state;
  flow_rec_t wdata_rdata;
  ft_desc_t c1_desc;
  logic [TAB_WAYS-1:0] c1_bad;
  logic c1_marked;
  logic c1_complete;
  logic [TAB_WAYS-1:0] c1_mask;
  ft_dep_t c1_dep;

  assign c1_load = !c1_valid_r || c1_move;
  assign o_ev_ready = !c0_valid_r || c1_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c0_valid_r <= 1'b0;
      c1_valid_r <= 1'b0;
    end else begin
      if (o_ev_ready) begin
        c0_valid_r <= i_ev_valid;
      end
      if (c1_load) begin
        c1_valid_r <= c0_valid_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_ev_valid && o_ev_ready) begin
      c0_place_bad_r <= i_ev_place_bad;
    end
    if (c1_load) begin
      c1_place_bad_r <= c0_place_bad_r;
    end
  end

  // Entries that may send a write job, counted against the room of the job queues so that stage 2
  // seldom waits for room and write responses are never held up behind it
  logic c0_cap_r;
  logic c1_cap_r;
  logic c2_cap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c0_cap_r <= 1'b0;
      c1_cap_r <= 1'b0;
      c2_cap_r <= 1'b0;
    end else begin
      if (o_ev_ready) begin
        c0_cap_r <= i_ev_valid && i_ev_cap;
      end
      if (c1_load) begin
        c1_cap_r <= c0_valid_r && c0_cap_r;
      end
      if (c1_move) begin
        c2_cap_r <= c1_valid_r && c1_cap_r;
      end else if (fire) begin
        c2_cap_r <= 1'b0;
      end
    end
  end

  assign o_reserved = 2'(c0_cap_r) + 2'(c1_cap_r) + 2'(c2_cap_r);

  mly_ftab_fetch u_fetch (
      .i_clk(i_clk),
      .i_load(i_ev_valid && o_ev_ready),
      .i_idx(i_ev_idx),
      .i_move(c0_valid_r && c1_load),
      .o_idx(c1_idx_r),
      .i_wr(i_wr),
      .i_state_we(o_wr_set),
      .i_state_idx(act_r.idx),
      .i_state({
        act_r.wr_way,
        act_r.wr_gen,
        act_r.wr_disp,
        act_r.wr_hint_mask,
        act_r.wr_hint_value,
        act_r.wr_copies
      }),
      .o_sum(sum),
      .o_key(key_rdata),
      .o_seen(seen_rdata),
      .o_wr_state(wr_state),
      .o_wdata(wdata_rdata),
      .o_desc(c1_desc),
      .o_bad(c1_bad),
      .o_marked(c1_marked),
      .o_mask(c1_mask),
      .o_dep(c1_dep)
  );

  // Replacement order and ways that may not be replaced
  logic [TAB_WAYS-1:0][WAY_W-1:0] victim_order;
  logic [TAB_WAYS-1:0] ending;

  mly_ftab_victim u_victim (
      .i_sum         (sum),
      .i_bad         (c1_bad),
      .o_victim_order(victim_order),
      .o_ending      (ending)
  );

  // Record write of a new flow in way w, with the top words of every other way that skip leaves
  // out, all drawn from the bucket's ways as tags gives them after the write
  function automatic ft_act_t write_tagged(ft_act_t base, bucket_t bucket, way_t w,
                                           way_tag_t [TAB_WAYS-1:0] tags,
                                           logic [TAB_WAYS-1:0] skip, logic disp,
                                           logic [GEN_W-1:0] gen, flow_rec_t rec);
    ft_act_t a;
    way_tag_t [TAB_WAYS-1:0] after;
    top_word_t [TAB_WAYS-1:0] top;
    logic [TAB_WAYS-1:0] tops;
    flow_rec_t written;
    after = tags;
    after[w] = '{valid: 1'b1, disp: disp, gen: gen};
    for (int v = 0; v < TAB_WAYS; v++) begin
      top[v] = top_of(way_t'(v), after);
    end
    tops = ~skip & ~(TAB_WAYS'(1) << w);
    written = rec;
    written[REC_W-1-:TOP_W] = top[w];
    a = write_record(base, base.idx, bucket, w, written);
    a.shape[w[1]] = record_shape(bucket, w, tops[w^WAY_W'(1)], top[w^WAY_W'(1)]);
    a.job_en[!w[1]] = (tops[2*(!w[1])+:2] != 2'b00);
    a.shape[!w[1]] = top_shape(bucket, tops[2*(!w[1])+:2], top[2*(!w[1])+:2]);
    a.wr_pend = a.job_en;
    a.wr_copies = 1'b1;
    return a;
  endfunction

  // Second round trip over every way not read yet
  function automatic ft_act_t read_rest(ft_act_t base, ft_idx_t idx, bucket_t bucket,
                                        logic [TAB_WAYS-1:0] mask);
    ft_act_t a;
    a = plan_reads(base, idx, bucket, ~mask);
    a.rd_set = 1'b1;
    a.rd_idx = idx;
    a.rd_round2 = 1'b1;
    return a;
  endfunction

  // Stage 1, decision
  always_comb begin
    ft_idx_t idx;
    ftab_op_e op;
    bucket_t bucket;
    way_t home;
    way_t way;
    way_t partner;
    way_t source;
    logic [TAB_WAYS-1:0] mask;
    logic [TAB_WAYS-1:0] read_ok;
    logic [TAB_WAYS-1:0] known;
    logic [TAB_WAYS-1:0] free_way;
    logic [TAB_WAYS-1:0] bad;
    logic [TAB_WAYS-1:0] own;
    logic [TAB_WAYS-1:0] written;
    logic [TAB_WAYS-1:0] failed;
    way_tag_t [TAB_WAYS-1:0] tags;
    logic directory_ok;
    logic complete;
    logic need_state;
    logic own_fail;
    logic partner_ok;
    logic [1:0] pair_bit;
    logic disp;
    logic [GEN_W-1:0] gen;
    ft_idx_t dep;

    idx = c1_idx_r;
    op = c1_desc.op;
    bucket = c1_desc.bucket;
    home = c1_desc.home;
    // Only an insert chooses its way, so its write keeps it in the write state
    way = (i_state.wphase[idx] && !c1_desc.init && op == FOP_LOOKUP_INSERT) ? wr_state.way : c1_desc.way;
    partner = way ^ WAY_W'(1);
    mask = i_state.round2[idx] ? '1 : c1_mask;
    dep = {1'b0, c1_dep.idx};
    bad = c1_bad;
    own = TAB_WAYS'(1) << way;

    // Bucket state: ways read, and the others from the directory of the home way for an insert or
    // of the named way otherwise. A bucket with any mark in the bad-place table trusts no
    // directory.
    source = (op == FOP_LOOKUP_INSERT) ? home : way;
    for (int w = 0; w < TAB_WAYS; w++) begin
      read_ok[w] = mask[w] && sum[w].ok;
    end
    directory_ok = !c1_marked && read_ok[source];
    for (int w = 0; w < TAB_WAYS; w++) begin
      if (read_ok[w] || way_t'(w) == source) begin
        tags[w] = '{valid: sum[w].valid, disp: sum[w].disp, gen: sum[w].gen};
      end else begin
        tags[w] = sum[source].dir[(way_t'(w)^source)-WAY_W'(1)];
      end
      known[w] = read_ok[w] || directory_ok || bad[w];
      // A bad way reads as empty but is never free
      free_way[w] = known[w] && !tags[w].valid && !bad[w];
    end
    complete = (known == '1);
    c1_complete = complete;
    need_state = !complete && (mask != '1);
    partner_ok = sum[partner].ok && !bad[partner];
    pair_bit = way[1] ? 2'b10 : 2'b01;
    disp = 1'b0;
    gen = '0;

    // Write phase: the ways written, and those on a port whose response failed
    written = own | ((wr_state.copies && op != FOP_WRITE) ? ~bad : '0);
    failed = {{2{i_state.err_port[idx][1]}}, {2{i_state.err_port[idx][0]}}};
    own_fail = i_state.err_port[idx][way[1]];

    act = '0;
    act.idx = idx;
    act.rsp.op = op;
    act.rsp.tag = c1_desc.tag;
    act.rsp.bucket = bucket;
    act.cnt_rd_err = i_state.rd_err[idx] && !i_state.wphase[idx];
    act.cnt_wr_err = i_state.wr_err[idx] && i_state.wphase[idx];
    act.job.id = idx;

    // One memory-error event per failed phase, naming the lower port that failed
    act.merr_en = act.cnt_rd_err || act.cnt_wr_err;
    act.merr_flow.bucket = bucket;
    act.merr_flow.way = (op == FOP_LOOKUP || op == FOP_LOOKUP_INSERT || op == FOP_WALK) ? home : way;
    act.merr_port = i_state.err_port[idx][0] ? 2'd0 : 2'd1;
    act.merr_write = i_state.wphase[idx];

    act.free_init = c1_desc.init;

    if (c1_desc.init) begin
      // Empty bucket written, or left to be read whole with the ways of a failed port marked bad
      act.hint_en = 1'b1;
      act.hint.bucket = bucket;
      act.hint.mask = 2'b11;
      act.hint.value = i_state.wr_err[idx] ? 2'b11 : 2'b00;
      act.free_en = 1'b1;
      act.bad_en = i_state.wr_err[idx];
      act.bad.place_set = failed;
      act.merr_flow.way = i_state.err_port[idx][0] ? 2'd0 : 2'd2;
    end else if (i_state.wphase[idx]) begin
      act.free_en = 1'b1;
      act.rsp_en = 1'b1;
      act.merr_flow.way = way;
      act.merr_flow.gen = (op == FOP_WRITE) ? wdata_rdata.body.gen : wr_state.gen;
      act.hint.bucket = bucket;

      // A failed record write leaves its place bad and a failed top word its directory stale. A
      // record written at a bad place brings its own, older directory. Directories written with
      // the whole bucket known are fresh again.
      act.bad_en = 1'b1;
      act.bad.place_set = written & failed & own;
      act.bad.place_clr = written & ~failed & own;
      act.bad.dir_set = written & failed & ~own;
      if (op == FOP_WRITE && i_state.place_bad[idx] && !own_fail) begin
        act.bad.dir_set = own;
      end
      if (op != FOP_WRITE && !wr_state.copies) begin
        act.bad.dir_set = '1;
      end
      act.bad.dir_clr = (op != FOP_WRITE && wr_state.copies) ? (written & ~failed) : '0;

      if (own_fail) begin
        // A failed write returns its place and the record it carried
        act.rsp.status = FST_WR_ERR;
        act.rsp.way = way;
        case (op)
          FOP_WRITE: act.rsp.rec = wdata_rdata;
          FOP_DELETE: act.rsp.rec = cleared_record(wr_state.gen, wr_state.disp);
          default: act.rsp.rec = new_record(key_rdata, wr_state.gen, wr_state.disp);
        endcase
        // Only bits being set are kept, since a later write-back can bring the new flow back
        act.hint_en = (op != FOP_WRITE) && ((wr_state.hint_mask & wr_state.hint_value) != 2'b00);
        act.hint.mask = wr_state.hint_mask & wr_state.hint_value;
        act.hint.value = act.hint.mask;
      end else begin
        case (op)
          FOP_LOOKUP_INSERT: begin
            // Answered when the way was chosen
            act.rsp_en = 1'b0;
          end
          FOP_REPLACE: begin
            act.rsp.status = FST_INSERTED;
            act.rsp.way = way;
            act.rsp.rec = new_record(key_rdata, wr_state.gen, wr_state.disp);
            act.cnt_insert = 1'b1;
          end
          default: begin
            act.rsp.status = FST_DONE;
          end
        endcase
        act.hint_en = (op != FOP_WRITE) && (wr_state.hint_mask != 2'b00);
        act.hint.mask = wr_state.hint_mask;
        act.hint.value = wr_state.hint_value;
      end

      // A lookup that read the other ways beside this write takes the written record for this
      // way. It is answered here once its own reads are in, and otherwise only a hit is answered
      // here and the lookup finishes when its reads are in. A hit of its own that its read port
      // could not keep is read again, leaving out this way.
      if (op == FOP_WRITE && i_state.dep_valid[idx]) begin
        logic write_hit;
        logic reads_done;
        write_hit = !i_state.wr_err[idx] && wdata_rdata.body.valid && wdata_rdata.body.key == key_rdata;
        reads_done = i_state.rdone[dep] || (c2_valid_r && act_r.wait_en && act_r.idx == dep);
        act.dep_en = 1'b1;
        act.dep_idx = c1_dep.idx;
        act.dep_hit = write_hit && !i_state.hit[dep];
        act.second_idx = dep;
        act.second_rsp.op = FOP_LOOKUP;
        act.second_rsp.tag = c1_dep.tag;
        act.second_rsp.bucket = bucket;
        if (write_hit) begin
          act.second_rsp.status = FST_HIT;
          act.second_rsp.way = way;
          act.second_rsp.rec = wdata_rdata;
        end else begin
          act.second_rsp.status = i_state.rd_err[dep] ? FST_RD_ERR : FST_MISS;
        end
        act.second_en = reads_done || act.dep_hit;
        act.second_rsp_en = !i_state.hit[dep];
        act.second_free = reads_done;
        if (reads_done && !write_hit && i_state.rehit[dep]) begin
          act.second_en = 1'b0;
          act.rd_set = 1'b1;
          act.rd_idx = dep;
          act = plan_reads(act, dep, bucket, ~(TAB_WAYS'(1) << way));
        end
      end
    end else begin
      case (op)
        FOP_LOOKUP: begin
          // A lookup beside a write-back waits for it, unless stage 2 finishes the write now
          logic resolving;
          resolving = c2_valid_r && act_r.dep_en && !idx[TABLE_IDX_W] &&
              (act_r.dep_idx == idx[TABLE_IDX_W-1:0]);
          if (i_state.lk_wait[idx] && !resolving) begin
            act.wait_en = 1'b1;
          end else if (i_state.rehit[idx] && !(resolving && act_r.dep_hit)) begin
            act.rd_set = 1'b1;
            act.rd_idx = idx;
            act = plan_reads(act, idx, bucket, c1_mask);
          end else begin
            act.free_en = 1'b1;
            act.rsp_en = !(i_state.hit[idx] || (resolving && act_r.dep_hit));
            act.rsp.status = i_state.rd_err[idx] ? FST_RD_ERR : FST_MISS;
          end
        end

        FOP_LOOKUP_INSERT: begin
          if (i_state.hit[idx]) begin
            act.free_en = 1'b1;
          end else if (i_state.rd_err[idx]) begin
            act.free_en = 1'b1;
            act.rsp_en = 1'b1;
            act.rsp.status = FST_RD_ERR;
          end else begin
            // Home way, then its partner, then the other pair. A bucket that is not known whole
            // is read whole first, and a full one too, to rank its flows.
            logic choose;
            logic need_reads;
            way_t pick;
            way_t mate;
            way_t low;
            way_t high;
            mate = home ^ WAY_W'(1);
            low = {~home[1], 1'b0};
            high = {~home[1], 1'b1};
            choose = 1'b1;
            need_reads = 1'b0;
            pick = home;
            if (need_state) begin
              choose = 1'b0;
              need_reads = 1'b1;
            end else if (free_way[home]) begin
              pick = home;
            end else if (free_way[mate]) begin
              pick = mate;
            end else if (free_way[low]) begin
              pick = low;
            end else if (free_way[high]) begin
              pick = high;
            end else begin
              choose = 1'b0;
              need_reads = (mask != '1);
            end
            if (choose) begin
              // The insert is answered now and its write completes behind it, holding the bucket
              disp = (pick != home);
              gen = tags[pick].gen + 1'b1;
              act = write_tagged(act, bucket, pick, tags, bad, disp, gen,
                                 seen_record(new_record(key_rdata, gen, disp), seen_rdata));
              act.rsp_en = 1'b1;
              act.rsp.status = FST_INSERTED;
              act.rsp.way = pick;
              act.rsp.rec = new_record(key_rdata, gen, disp);
              act.cnt_insert = 1'b1;
              act.wr_gen = gen;
              act.wr_disp = disp;
              act.wr_hint_mask = disp ? (pick[1] ? 2'b10 : 2'b01) : 2'b00;
              act.wr_hint_value = act.wr_hint_mask;
            end else if (need_reads) begin
              act = read_rest(act, idx, bucket, mask);
            end else begin
              act.free_en = 1'b1;
              act.rsp_en = 1'b1;
              act.rsp.status = FST_FULL;
              act.rsp.victim_order = victim_order;
              act.rsp.way_valid = ~bad & ~ending;
            end
          end
        end

        FOP_DELETE: begin
          if (!sum[way].ok) begin
            // The place may still hold the ended flow, so it reads as empty until a write succeeds
            act.free_en = 1'b1;
            act.rsp_en = 1'b1;
            act.rsp.status = FST_RD_ERR;
            act.bad_en = 1'b1;
            act.bad.place_set = own;
          end else if (need_state) begin
            act = read_rest(act, idx, bucket, mask);
          end else begin
            way_tag_t [TAB_WAYS-1:0] cleared;
            top_word_t [TAB_WAYS-1:0] top;
            logic [TAB_WAYS-1:0] tops;
            cleared = tags;
            cleared[way] = '{valid: 1'b0, disp: sum[way].disp, gen: sum[way].gen};
            for (int w = 0; w < TAB_WAYS; w++) begin
              top[w] = top_of(way_t'(w), cleared);
            end
            tops = complete ? (own | ~bad) : own;
            for (int q = 0; q < 2; q++) begin
              act.job_en[q] = (tops[2*q+:2] != 2'b00);
              act.shape[q] = top_shape(bucket, tops[2*q+:2], top[2*q+:2]);
            end
            act.wr_set = 1'b1;
            act.wr_pend = act.job_en;
            act.wr_way = way;
            act.wr_gen = sum[way].gen;
            act.wr_disp = sum[way].disp;
            act.wr_copies = complete;
            // A partner that could not be read keeps the pair's bit as it is
            act.wr_hint_mask = partner_ok ? pair_bit : 2'b00;
            act.wr_hint_value = (sum[partner].valid && sum[partner].disp) ? pair_bit : 2'b00;
          end
        end

        FOP_REPLACE: begin
          if (bad[way]) begin
            // The whole bucket was read, so the requester can choose again
            act.free_en = 1'b1;
            act.rsp_en  = 1'b1;
            if (i_state.rd_err[idx]) begin
              act.rsp.status = FST_RD_ERR;
            end else begin
              act.rsp.status = FST_FULL;
              act.rsp.victim_order = victim_order;
              act.rsp.way_valid = ~bad & ~ending;
            end
          end else if (!sum[way].ok) begin
            act.free_en = 1'b1;
            act.rsp_en = 1'b1;
            act.rsp.status = FST_RD_ERR;
          end else if (need_state) begin
            act = read_rest(act, idx, bucket, mask);
          end else begin
            disp = (home != way);
            gen = sum[way].gen + 1'b1;
            act = write_tagged(act, bucket, way, tags, complete ? bad : ~own, disp, gen,
                               seen_record(new_record(key_rdata, gen, disp), seen_rdata));
            act.wr_copies = complete;
            act.wr_gen = gen;
            act.wr_disp = disp;
            if (partner_ok) begin
              act.wr_hint_mask = pair_bit;
              act.wr_hint_value = (disp || (sum[partner].valid && sum[partner].disp)) ?
                  pair_bit : 2'b00;
            end else begin
              act.wr_hint_mask  = disp ? pair_bit : 2'b00;
              act.wr_hint_value = act.wr_hint_mask;
            end
          end
        end

        FOP_WRITE: begin
          // A write that waited for its bucket, sent with the data it brought
          act = write_record(act, idx, bucket, way, wdata_rdata);
          act.job.strb[1] = c1_place_bad_r ? '1 : ~TOP_STRB;
          act.wr_place_bad = c1_place_bad_r;
        end

        default: begin
          // Walk
          act.free_en = 1'b1;
          act.rsp_en = 1'b1;
          act.rsp.status = i_state.rd_err[idx] ? FST_RD_ERR : FST_DONE;
        end
      endcase
    end

    // A read error of a delete or replace that goes on to read the rest of its bucket is counted
    // once its reads are all in
    if (act.rd_round2) begin
      act.cnt_rd_err = 1'b0;
      act.merr_en = act.cnt_wr_err;
    end
  end

  // Stage 2, action
  assign c1_move = !c2_valid_r || c2_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c2_valid_r  <= 1'b0;
      c2_second_r <= 1'b0;
    end else begin
      if (c1_move) begin
        c2_valid_r <= c1_valid_r;
      end
      if (fire && !c2_second_r && act_r.second_en) begin
        c2_second_r <= 1'b1;
      end else if (fire) begin
        c2_second_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (c1_move && c1_valid_r) begin
      act_r <= act;
    end
  end

  assign rsp_need = c2_second_r ? act_r.second_rsp_en : act_r.rsp_en;
  assign others_ok = c2_second_r ||
      ((!act_r.ar_en[0] || i_ar_ready[0]) && (!act_r.ar_en[1] || i_ar_ready[1]) &&
       ((act_r.job_en & ~i_job_ready) == 2'b00) && (!act_r.hint_en || i_hint_ready));
  assign fire = c2_valid_r && others_ok && (!rsp_need || i_rsp_grant);
  assign c2_done = fire && (c2_second_r || !act_r.second_en);

  assign o_rsp_valid = c2_valid_r && rsp_need && others_ok;
  assign o_rsp = c2_second_r ? act_r.second_rsp : act_r.rsp;

  // Commands that stage 2 holds, from registers, so that I2 yields to them without waiting for
  // the answer's grant
  assign o_ar_held = (c2_valid_r && !c2_second_r) ? act_r.ar_en : 2'b00;
  assign o_job_held = (c2_valid_r && !c2_second_r) ? act_r.job_en : 2'b00;

  assign o_ar_valid = (fire && !c2_second_r) ? act_r.ar_en : 2'b00;
  assign o_ar = act_r.ar;
  assign o_job_valid = (fire && !c2_second_r) ? act_r.job_en : 2'b00;

  for (genvar q = 0; q < 2; q++) begin : g_job
    assign o_job[q] = port_job(act_r.job, act_r.shape[q]);
  end

  assign o_hint_valid = fire && !c2_second_r && act_r.hint_en;
  assign o_hint = act_r.hint;
  assign o_bad_valid = fire && !c2_second_r && act_r.bad_en;
  assign o_bad_bucket = act_r.rsp.bucket;
  assign o_bad = act_r.bad;
  assign o_dep_resolve = fire && !c2_second_r && act_r.dep_en;
  assign o_dep_idx = act_r.dep_idx;
  assign o_dep_hit = act_r.dep_hit;
  assign o_wait = fire && !c2_second_r && act_r.wait_en;
  assign o_wait_idx = act_r.idx;
  assign o_merr_valid = fire && !c2_second_r && act_r.merr_en;
  assign o_merr_flow = act_r.merr_flow;
  assign o_merr_port = act_r.merr_port;
  assign o_merr_write = act_r.merr_write;

  assign o_free = fire && (c2_second_r ? act_r.second_free : act_r.free_en);
  assign o_free_idx = c2_second_r ? act_r.second_idx : act_r.idx;
  assign o_free_init = !c2_second_r && act_r.free_init;
  assign o_rd_set = fire && !c2_second_r && act_r.rd_set;
  assign o_rd_idx = act_r.rd_idx;
  assign o_rd_pend = act_r.rd_pend;
  assign o_rd_round2 = act_r.rd_round2;
  assign o_wr_set = fire && !c2_second_r && act_r.wr_set;
  assign o_wr_idx = act_r.idx;
  assign o_wr_pend = act_r.wr_pend;
  assign o_wr_place_bad = act_r.wr_place_bad;
  assign o_cnt_insert = fire && !c2_second_r && act_r.cnt_insert;
  assign o_cnt_rd_err = fire && !c2_second_r && act_r.cnt_rd_err;
  assign o_cnt_wr_err = fire && !c2_second_r && act_r.cnt_wr_err;

`ifndef SYNTHESIS
  a_rsp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_rsp_valid && !i_rsp_grant |=> c2_valid_r);
  // Top words of other ways are written only from a bucket known whole, and never from a directory
  // of a marked bucket
  a_copies_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c1_valid_r && act.wr_copies |-> c1_complete);
  a_marked_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    c1_valid_r && act.wr_copies && c1_marked |-> ((c1_mask | c1_bad) == '1 || i_state.round2[c1_idx_r]));
  a_free_or_continue :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    fire && !c2_second_r |-> act_r.free_en || act_r.rd_set || act_r.wr_set || act_r.wait_en);
`endif

endmodule
