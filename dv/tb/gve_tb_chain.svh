// Decision chain monitor

// Print with +chain the mean time of each step of an 8x8 CU of instance 0,
// counted from the luma issue of the CU

localparam int CHAIN_EVENTS = 35;

typedef longint chain_stamps_t[CHAIN_EVENTS];

string chain_names[CHAIN_EVENTS] = '{
    "luma issue",
    "previous CU commit done in nbr",
    "previous CU luma replay done",
    "luma fwd ref request",
    "luma fwd ref first beat",
    "luma fwd ref last beat",
    "luma pred first row to xfm",
    "luma pred last row to xfm",
    "luma rec ref request",
    "luma rec ref first beat",
    "luma rec ref last beat",
    "luma pred first row to inv",
    "luma pred last row to inv",
    "luma levels first group",
    "luma levels last group",
    "luma rate engine start",
    "luma rate result",
    "luma distortion result",
    "luma cost taken",
    "chroma issue",
    "chroma fwd ref request",
    "chroma fwd ref last beat",
    "chroma pred first row to xfm",
    "chroma pred last row to xfm",
    "chroma pred last row to inv",
    "chroma levels last group",
    "chroma rate result",
    "chroma distortion result",
    "chroma cost taken",
    "record accepted",
    "commit accepted",
    "commit done in nbr",
    "luma replay first beat",
    "luma replay done",
    "next luma issue"
};

localparam int CH_ISSUE = 0;
localparam int CH_PREV_COMMIT = 1;
localparam int CH_PREV_REPLAY = 2;
localparam int CH_FWD_REQ = 3;
localparam int CH_FWD_FIRST = 4;
localparam int CH_FWD_LAST = 5;
localparam int CH_XFM_FIRST = 6;
localparam int CH_XFM_LAST = 7;
localparam int CH_REC_REQ = 8;
localparam int CH_REC_FIRST = 9;
localparam int CH_REC_LAST = 10;
localparam int CH_INV_FIRST = 11;
localparam int CH_INV_LAST = 12;
localparam int CH_LEVEL_FIRST = 13;
localparam int CH_LEVEL_LAST = 14;
localparam int CH_RATE_START = 15;
localparam int CH_RATE = 16;
localparam int CH_DIST = 17;
localparam int CH_COST = 18;
localparam int CH_C_ISSUE = 19;
localparam int CH_C_FWD_REQ = 20;
localparam int CH_C_FWD_LAST = 21;
localparam int CH_C_XFM_FIRST = 22;
localparam int CH_C_XFM_LAST = 23;
localparam int CH_C_INV_LAST = 24;
localparam int CH_C_LEVEL_LAST = 25;
localparam int CH_C_RATE = 26;
localparam int CH_C_DIST = 27;
localparam int CH_C_COST = 28;
localparam int CH_RECORD = 29;
localparam int CH_COMMIT = 30;
localparam int CH_COMMIT_DONE = 31;
localparam int CH_REPLAY_FIRST = 32;
localparam int CH_REPLAY_DONE = 33;
localparam int CH_NEXT = 34;

bit chain_on = 1'b0;
longint chain_cycle = 0;
chain_stamps_t chain_cus[$];
int chain_tag_cu[64];
bit chain_tag_chroma[64];
int chain_zidx[$];
int chain_decided = 0;
int chain_committed = 0;
int chain_replayed = 0;
int chain_replay_started = 0;
bit chain_commit_wait = 1'b0;
int chain_luma_count = 0;

initial begin
  chain_on = $test$plusargs("chain");
  foreach (chain_tag_cu[t]) chain_tag_cu[t] = -1;
end

// Stamp the first or the last time an event of a job is seen
function automatic void chain_stamp(int cu, int event_index, bit keep_first);
  if (cu < 0 || cu >= chain_cus.size()) return;
  if (keep_first && chain_cus[cu][event_index] >= 0) return;
  chain_cus[cu][event_index] = chain_cycle;
endfunction

function automatic void chain_stamp_tag(int tag, int luma_index, int chroma_index, bit keep_first);
  int cu = chain_tag_cu[tag];
  int event_index = chain_tag_chroma[tag] ? chroma_index : luma_index;
  if (event_index < 0) return;
  chain_stamp(cu, event_index, keep_first);
endfunction

always @(posedge clk) chain_cycle <= chain_cycle + 1;

// Sample every handshake mid-cycle, once the combinational readies settle
always @(negedge clk) begin
  if (chain_on && g_instance[0].apb_if.rst_n === 1'b1) begin
    // Issue
    if (g_instance[0].u_top.rdo_push && g_instance[0].u_top.rdo_job.intra) begin
      automatic int tag = int'(g_instance[0].u_top.rdo_job.tag);
      if (!g_instance[0].u_top.rdo_job.chroma) begin
        automatic chain_stamps_t stamps;
        foreach (stamps[e]) stamps[e] = -1;
        stamps[CH_ISSUE] = chain_cycle;
        if (chain_cus.size() > 0) chain_cus[chain_cus.size()-1][CH_NEXT] = chain_cycle;
        chain_cus.push_back(stamps);
        chain_zidx.push_back(int'(g_instance[0].u_top.rdo_job.zidx));
        chain_tag_cu[tag] = chain_cus.size() - 1;
        chain_tag_chroma[tag] = 1'b0;
      end else begin
        chain_tag_cu[tag] = chain_cus.size() - 1;
        chain_tag_chroma[tag] = 1'b1;
        chain_stamp(chain_cus.size() - 1, CH_C_ISSUE, 1'b1);
      end
    end

    // Reference requests and beats at the two cores
    if (g_instance[0].u_top.ref_fwd_req_valid && g_instance[0].u_top.ref_fwd_req_ready)
      chain_stamp_tag(int'(g_instance[0].u_top.u_intra.g_core[0].u_core.u_line.tag_r), CH_FWD_REQ,
                      CH_C_FWD_REQ, 1'b1);
    if (g_instance[0].u_top.ref_rec_req_valid && g_instance[0].u_top.ref_rec_req_ready)
      chain_stamp_tag(int'(g_instance[0].u_top.u_intra.g_core[1].u_core.u_line.tag_r), CH_REC_REQ,
                      -1, 1'b1);
    if (g_instance[0].u_top.ref_fwd_valid && g_instance[0].u_top.ref_fwd_ready) begin
      automatic int tag = int'(g_instance[0].u_top.u_intra.g_core[0].u_core.u_line.tag_r);
      chain_stamp_tag(tag, CH_FWD_FIRST, -1, 1'b1);
      if (g_instance[0].u_top.ref_fwd.last) chain_stamp_tag(tag, CH_FWD_LAST, CH_C_FWD_LAST, 1'b0);
    end
    if (g_instance[0].u_top.ref_rec_valid && g_instance[0].u_top.ref_rec_ready) begin
      automatic int tag = int'(g_instance[0].u_top.u_intra.g_core[1].u_core.u_line.tag_r);
      chain_stamp_tag(tag, CH_REC_FIRST, -1, 1'b1);
      if (g_instance[0].u_top.ref_rec.last) chain_stamp_tag(tag, CH_REC_LAST, -1, 1'b0);
    end

    // Prediction rows
    if (g_instance[0].u_top.pred_xfm_valid && g_instance[0].u_top.pred_xfm_ready) begin
      automatic int tag = int'(g_instance[0].u_top.pred_xfm.tag);
      chain_stamp_tag(tag, CH_XFM_FIRST, CH_C_XFM_FIRST, 1'b1);
      chain_stamp_tag(tag, CH_XFM_LAST, CH_C_XFM_LAST, 1'b0);
    end
    if (g_instance[0].u_top.pred_inv_valid && g_instance[0].u_top.pred_inv_ready) begin
      automatic int tag = int'(g_instance[0].u_top.pred_inv.tag);
      chain_stamp_tag(tag, CH_INV_FIRST, -1, 1'b1);
      chain_stamp_tag(tag, CH_INV_LAST, CH_C_INV_LAST, 1'b0);
    end

    // Levels, rate, distortion and cost
    if (g_instance[0].u_top.level_push) begin
      automatic int tag = int'(g_instance[0].u_top.level.tag);
      chain_stamp_tag(tag, CH_LEVEL_FIRST, -1, 1'b1);
      chain_stamp_tag(tag, CH_LEVEL_LAST, CH_C_LEVEL_LAST, 1'b0);
    end
    if (g_instance[0].u_top.u_rate.u_cost.o_freeze)
      chain_stamp_tag(int'(g_instance[0].u_top.u_rate.job.tag), CH_RATE_START, -1, 1'b1);
    if (g_instance[0].u_top.rate_valid && g_instance[0].u_top.rate_ready)
      chain_stamp_tag(int'(g_instance[0].u_top.rate.tag), CH_RATE, CH_C_RATE, 1'b1);
    if (g_instance[0].u_top.dist_valid && g_instance[0].u_top.dist_ready)
      chain_stamp_tag(int'(g_instance[0].u_top.distortion.tag), CH_DIST, CH_C_DIST, 1'b1);
    if (g_instance[0].u_top.u_dec.u_sched.cost_take)
      chain_stamp_tag(int'(g_instance[0].u_top.u_dec.u_sched.cost_tag), CH_COST, CH_C_COST, 1'b1);

    // Record, commit and replay, in CU order
    if (g_instance[0].u_top.u_dec.record_valid && g_instance[0].u_top.u_dec.record_ready) begin
      chain_stamp(chain_decided, CH_RECORD, 1'b1);
      chain_decided++;
    end
    if (chain_commit_wait && g_instance[0].u_top.u_nbr.commit_idle) begin
      chain_stamp(chain_committed - 1, CH_COMMIT_DONE, 1'b1);
      chain_commit_wait = 1'b0;
    end
    if (g_instance[0].u_top.commit_valid && g_instance[0].u_top.commit_ready &&
        g_instance[0].u_top.commit.kind == gve_pkg::COMMIT_CU) begin
      chain_stamp(chain_committed, CH_COMMIT, 1'b1);
      chain_committed++;
      chain_commit_wait = 1'b1;
    end
    if (g_instance[0].u_top.replay_valid && g_instance[0].u_top.replay_ready &&
        !g_instance[0].u_top.replay.is_group) begin
      chain_stamp(chain_replay_started, CH_REPLAY_FIRST, 1'b1);
      chain_replay_started++;
    end
    if (int'(g_instance[0].u_top.u_rate.luma_count) != chain_luma_count) begin
      chain_luma_count = int'(g_instance[0].u_top.u_rate.luma_count);
      chain_stamp(chain_replayed, CH_REPLAY_DONE, 1'b1);
      chain_replayed++;
    end
  end
end

// Print the mean offsets of CUs that follow another CU of the same quadrant
final begin
  if (chain_on) begin
    automatic longint sum[CHAIN_EVENTS];
    automatic longint low[CHAIN_EVENTS];
    automatic longint high[CHAIN_EVENTS];
    automatic int count[CHAIN_EVENTS];
    automatic longint period_sum[3];
    automatic int period_count[3];
    automatic
    string
    period_names[3] = '{"inside a quadrant", "at a quadrant start", "at a CTU start"};

    foreach (sum[e]) begin
      sum[e]   = 0;
      count[e] = 0;
      low[e]   = 1 << 30;
      high[e]  = -(1 << 30);
    end
    foreach (period_sum[k]) begin
      period_sum[k]   = 0;
      period_count[k] = 0;
    end
    for (int cu = 0; cu + 1 < chain_cus.size(); cu++) begin
      automatic int kind = (chain_zidx[cu+1] == 0) ? 2 : (chain_zidx[cu+1] % 4 == 0) ? 1 : 0;
      automatic longint period = chain_cus[cu][CH_NEXT] - chain_cus[cu][CH_ISSUE];
      period_sum[kind] += period;
      period_count[kind]++;
      if (kind != 0) continue;
      if (cu > 0 && chain_zidx[cu] % 4 != 0) begin
        chain_cus[cu][CH_PREV_COMMIT] = chain_cus[cu-1][CH_COMMIT_DONE];
        chain_cus[cu][CH_PREV_REPLAY] = chain_cus[cu-1][CH_REPLAY_DONE];
      end
      foreach (sum[e]) begin
        automatic longint offset;
        if (chain_cus[cu][e] < 0) continue;
        offset = chain_cus[cu][e] - chain_cus[cu][CH_ISSUE];
        sum[e] += offset;
        count[e]++;
        if (offset < low[e]) low[e] = offset;
        if (offset > high[e]) high[e] = offset;
      end
    end
    $display("chain: %0d CUs of instance 0; offsets from the luma issue of CUs inside a quadrant",
             chain_cus.size());
    $display("chain: %-32s %8s %6s %6s %6s", "event", "mean", "min", "max", "CUs");
    foreach (sum[e]) begin
      if (count[e] == 0) $display("chain: %-32s %8s", chain_names[e], "never");
      else
        $display(
            "chain: %-32s %8.1f %6d %6d %6d",
            chain_names[e],
            real'(sum[e]) / count[e],
            low[e],
            high[e],
            count[e]
        );
    end
    foreach (period_sum[k]) begin
      if (period_count[k] > 0)
        $display(
            "chain: issue to next issue %-20s %8.1f over %0d CUs",
            period_names[k],
            real'(period_sum[k]) / period_count[k],
            period_count[k]
        );
    end
  end
end
