module mhn_trk_entry
  import mhn_pkg::*;
  import mhn_trk_pkg::*;
#(
    parameter logic [TXN_W-1:0] HID = '0
) (
    input logic clk,
    input logic rst_n,

    // allocation
    input logic alloc,
    /* verilator lint_off UNUSEDSIGNAL */
    // shared buses: each tracker keeps the fields it needs
    input alloc_req_t alloc_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic alloc_linked,
    input logic alloc_pulled,
    input logic [TXN_W-1:0] pull_hid,
    input logic pull_data_valid,
    input logic [CLUSTER_W-1:0] pull_data_cluster,

    // chain
    input logic head,
    input logic head_next,
    input logic release_event,
    input logic demote,
    input logic pull_mark,
    input logic owner_pulled,

    // lookup
    input logic issue,
    input logic wake_grant,
    input logic result_hit,
    input lookup_outcome_e result_outcome,
    /* verilator lint_off UNUSEDSIGNAL */
    input dir_decision_t result_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic slot_done_any,

    // acknowledgments
    input ack_status_t status,
    input logic compack_hit,

    // action handshakes
    input logic pick_line,
    input logic sent_line,
    input logic [DB_LINE_W-1:0] reserved_line,
    input logic pick_snoop,
    input logic sent_snoop,
    input logic pick_read,
    input logic sent_read,
    input logic sent_read_direct,
    input logic pick_data,
    input logic sent_data,
    input logic pick_rsp,
    input logic sent_rsp,
    input logic pick_write,
    input logic sent_write,
    input logic pick_alu,
    input logic pick_io,
    input logic sent_io,
    input logic pick_release,
    input logic sent_release,
    input logic pick_retire,
    input logic remove,

    // data and memory events
    input logic fill_hit,
    input logic [DB_LINE_W-1:0] fill_line,
    input logic fill_error,
    input logic dat_sent_hit,
    input logic handed_hit,
    input logic alu_done_hit,
    input logic alu_error,

    output entry_view_t view
);

  // request
  logic valid_q;
  req_op_e opcode_q;
  logic [REQUESTER_W-1:0] requester_q;
  logic [PARTITION_W-1:0] partition_q;
  logic [TXN_W-1:0] txn_id_q;
  logic [LINE_OFFSET_W-1:0] offset_q;
  amo_op_e amo_op_q;
  logic amo_size_q;
  logic [IO_TAG_W-1:0] io_tag_q;
  logic io_bind_q;
  logic [DB_LINE_W-1:0] io_line_q;

  // lookup and chain
  lookup_state_e lk_q;
  lookup_state_e lk_d;
  logic slot_seen_q;
  logic pulled_q;
  logic pull_data_q;
  logic [TXN_W-1:0] pull_hid_q;

  // decision
  logic snoop_valid_q;
  snp_op_e snoop_op_q;
  logic fwd_home_q;
  logic need_line_q;
  logic mem_read_q;
  logic mem_read_on_miss_q;
  logic wb_to_mem_q;
  grant_e grant_q;
  logic owner_valid_q;

  // progress, cleared by each allocation
  typedef struct packed {
    logic line_valid;
    logic [DB_LINE_W-1:0] line;
    logic line_owned;
    logic line_pick;
    logic snoop_pick;
    logic snoop_sent;
    logic read_pick;
    logic read_sent;
    logic read_direct;
    logic fill;
    logic data_error;
    logic data_pick;
    logic granted;
    logic rsp_pick;
    logic rsp_sent;
    logic write_pick;
    logic handed;
    logic alu_pick;
    logic alu_done;
    logic alu_error;
    logic io_pick;
    logic io_sent;
    logic release_pick;
    logic compack;
    logic own_armed;
    logic owner_pulled;
    logic retire_pick;
  } progress_t;

  progress_t progress_q;

  // decoded request and decision
  logic is_io;
  logic active;
  logic grant_data;
  logic need_line;
  logic line_ready;
  logic forward;
  logic settled;
  logic owner_delivered;
  logic cluster_data;
  logic read_late;
  logic read_needed;
  logic data_in_line;
  logic write_needed;
  logic own_pull;
  logic own_arrived;
  logic io_write_needed;
  logic compack_expected;

  assign is_io = (requester_q == REQUESTER_W'(IO_REQUESTER));
  assign active = valid_q && (lk_q == LK_ACTIVE);
  assign grant_data = (grant_q == GRANT_DATA_S) || (grant_q == GRANT_DATA_E);

  // a forward to an e owner also reserves a line, because a writeback
  // waiting in the chain may be pulled into it in place of the answer
  assign need_line = !is_io && (need_line_q || (snoop_valid_q && owner_valid_q));
  assign line_ready = !(need_line || io_bind_q) || progress_q.line_valid;

  // the status of this home id is read only after its own snoop went out
  assign forward = snoop_valid_q && (snoop_op_q != SNP_INVALIDATE);
  assign settled = !snoop_valid_q ||
      (progress_q.snoop_sent && status.snooped && status.acks_done && !status.data_pending);
  assign owner_delivered = forward && !fwd_home_q && settled && !status.fwd_miss &&
      !progress_q.owner_pulled;
  assign cluster_data = snoop_valid_q && settled && status.data_from_cluster;

  assign read_late = mem_read_on_miss_q && settled && (forward ? status.fwd_miss : !cluster_data);
  assign read_needed = mem_read_q || read_late;
  assign data_in_line = (progress_q.read_sent && !progress_q.read_direct && progress_q.fill) ||
      cluster_data;

  assign own_pull = (grant_q == GRANT_WB_PULL) && need_line_q;
  assign own_arrived = progress_q.own_armed && !status.data_pending;
  assign io_write_needed = cluster_data && (status.fwd_dirty || progress_q.owner_pulled);

  always_comb begin
    unique case (grant_q)
      GRANT_DATA_S: write_needed = cluster_data;
      GRANT_WB_PULL: write_needed = own_pull && wb_to_mem_q;
      GRANT_ATOMIC_DATA: write_needed = progress_q.alu_done && !progress_q.alu_error;
      GRANT_IO_READ: write_needed = io_write_needed;
      GRANT_IO_WRITE: write_needed = 1'b1;
      default: write_needed = 1'b0;
    endcase
  end

  assign compack_expected = active && !progress_q.compack &&
      (grant_data || (grant_q == GRANT_GRANT_M));

  // lookup state
  always_comb begin
    lk_d = lk_q;
    unique case (lk_q)
      LK_WAIT: begin
        if (release_event && !pulled_q) begin
          lk_d = LK_READY;
        end
      end
      LK_WAKE: begin
        if (demote) begin
          lk_d = LK_WAIT;
        end else if (wake_grant) begin
          lk_d = LK_READY;
        end
      end
      LK_READY: begin
        if (issue) begin
          lk_d = LK_LOOKUP;
        end else if (demote) begin
          lk_d = LK_WAIT;
        end
      end
      LK_LOOKUP: begin
        if (result_hit) begin
          unique case (result_outcome)
            LOOKUP_DONE: lk_d = LK_ACTIVE;
            LOOKUP_BEHIND_SLOT: lk_d = (head_next && !pulled_q && !pull_mark) ? LK_WAKE : LK_WAIT;
            default: begin
              if (!head_next || pulled_q || pull_mark) begin
                lk_d = LK_WAIT;
              end else if (slot_seen_q || slot_done_any) begin
                lk_d = LK_WAKE;
              end else begin
                lk_d = LK_REPLAY;
              end
            end
          endcase
        end
      end
      LK_REPLAY: begin
        if (demote) begin
          lk_d = LK_WAIT;
        end else if (slot_done_any) begin
          lk_d = LK_WAKE;
        end
      end
      default: begin
      end
    endcase
    if (alloc) begin
      lk_d = alloc_linked ? LK_WAIT : LK_READY;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      lk_q <= LK_WAIT;
      slot_seen_q <= 1'b0;
      pulled_q <= 1'b0;
      pull_data_q <= 1'b0;
      pull_hid_q <= '0;
    end else begin
      lk_q <= lk_d;
      if (alloc) begin
        valid_q <= 1'b1;
      end else if (remove) begin
        valid_q <= 1'b0;
      end
      if (alloc || issue) begin
        slot_seen_q <= 1'b0;
      end else if (slot_done_any && (lk_q == LK_LOOKUP)) begin
        slot_seen_q <= 1'b1;
      end
      if (alloc) begin
        pulled_q <= alloc_pulled;
      end else if (pull_mark) begin
        pulled_q <= 1'b1;
      end
      if ((alloc && alloc_pulled) || pull_mark) begin
        pull_data_q <= pull_data_valid &&
            (pull_data_cluster == (alloc ? alloc_req.requester[CLUSTER_W-1:0] :
                                           requester_q[CLUSTER_W-1:0]));
        pull_hid_q <= pull_hid;
      end
    end
  end

  // request fields, data only
  always_ff @(posedge clk) begin
    if (alloc) begin
      opcode_q <= alloc_req.opcode;
      requester_q <= alloc_req.requester;
      partition_q <= alloc_req.partition;
      txn_id_q <= alloc_req.txn_id;
      offset_q <= alloc_req.addr[LINE_OFFSET_W-1:0];
      amo_op_q <= alloc_req.amo_op;
      amo_size_q <= alloc_req.amo_size;
      io_tag_q <= alloc_req.io_tag;
      io_line_q <= alloc_req.db_line;
    end
  end

  // decision, kept from the lookup result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_valid_q <= 1'b0;
      snoop_op_q <= SNP_INVALIDATE;
      fwd_home_q <= 1'b0;
      need_line_q <= 1'b0;
      mem_read_q <= 1'b0;
      mem_read_on_miss_q <= 1'b0;
      wb_to_mem_q <= 1'b0;
      grant_q <= GRANT_NONE;
      owner_valid_q <= 1'b0;
      io_bind_q <= 1'b0;
    end else begin
      if (alloc) begin
        snoop_valid_q <= 1'b0;
        mem_read_q <= 1'b0;
        mem_read_on_miss_q <= 1'b0;
        grant_q <= GRANT_NONE;
        io_bind_q <= alloc_req.db_valid && (alloc_req.requester == REQUESTER_W'(IO_REQUESTER));
      end else if (result_hit && (lk_q == LK_LOOKUP) && (result_outcome == LOOKUP_DONE)) begin
        snoop_valid_q <= result_decision.snoop_valid;
        snoop_op_q <= result_decision.snoop_op;
        fwd_home_q <= result_decision.fwd_home;
        need_line_q <= result_decision.need_db_line;
        mem_read_q <= result_decision.mem_read;
        mem_read_on_miss_q <= result_decision.mem_read_on_miss;
        wb_to_mem_q <= result_decision.wb_data_to_mem;
        grant_q <= result_decision.grant;
        owner_valid_q <= (result_decision.state_before == DIR_E);
      end
    end
  end

  // progress flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      progress_q <= '0;
    end else if (alloc) begin
      progress_q <= '0;
    end else begin
      // data buffer line
      if (pick_line) begin
        progress_q.line_pick <= 1'b1;
      end
      if (sent_line) begin
        progress_q.line_valid <= 1'b1;
        progress_q.line <= io_bind_q ? io_line_q : reserved_line;
        progress_q.line_owned <= !io_bind_q;
      end else if (fill_hit && progress_q.read_sent && !progress_q.read_direct &&
                   !progress_q.line_valid) begin
        progress_q.line_valid <= 1'b1;
        progress_q.line <= fill_line;
        progress_q.line_owned <= 1'b1;
      end else if ((sent_read && sent_read_direct) || sent_release ||
                   (sent_data && grant_data && view.data_release) ||
                   (sent_write && view.write_release)) begin
        progress_q.line_owned <= 1'b0;
      end

      // snoop
      if (pick_snoop) begin
        progress_q.snoop_pick <= 1'b1;
      end
      if (sent_snoop) begin
        progress_q.snoop_sent <= 1'b1;
      end
      if (owner_pulled) begin
        progress_q.owner_pulled <= 1'b1;
      end

      // memory read and fill
      if (pick_read) begin
        progress_q.read_pick <= 1'b1;
      end
      if (sent_read) begin
        progress_q.read_sent   <= 1'b1;
        progress_q.read_direct <= sent_read_direct;
      end
      if (fill_hit && progress_q.read_sent && !progress_q.read_direct) begin
        progress_q.fill <= 1'b1;
        progress_q.data_error <= fill_error;
      end

      // grants and responses
      if (pick_data) begin
        progress_q.data_pick <= 1'b1;
      end
      if (dat_sent_hit) begin
        progress_q.granted <= 1'b1;
      end
      if (pick_rsp) begin
        progress_q.rsp_pick <= 1'b1;
      end
      if (sent_rsp) begin
        progress_q.rsp_sent  <= 1'b1;
        progress_q.own_armed <= own_pull;
        progress_q.granted   <= 1'b1;
      end
      if (compack_hit) begin
        progress_q.compack <= 1'b1;
      end

      // memory write
      if (pick_write) begin
        progress_q.write_pick <= 1'b1;
      end
      if (handed_hit) begin
        progress_q.handed <= 1'b1;
      end

      // alu
      if (pick_alu) begin
        progress_q.alu_pick <= 1'b1;
      end
      if (alu_done_hit) begin
        progress_q.alu_done  <= 1'b1;
        progress_q.alu_error <= alu_error;
      end

      // i/o completion, release and retirement
      if (pick_io) begin
        progress_q.io_pick <= 1'b1;
      end
      if (sent_io) begin
        progress_q.io_sent <= 1'b1;
      end
      if (pick_release) begin
        progress_q.release_pick <= 1'b1;
      end
      if (pick_retire) begin
        progress_q.retire_pick <= 1'b1;
      end
    end
  end

  // action requests
  logic retire_ready;

  always_comb begin
    unique case (grant_q)
      GRANT_DATA_S, GRANT_DATA_E: begin
        retire_ready = settled && (progress_q.granted || owner_delivered) && progress_q.compack &&
            (!write_needed || progress_q.handed) && !progress_q.line_owned;
      end
      GRANT_GRANT_M: retire_ready = settled && progress_q.rsp_sent && progress_q.compack;
      GRANT_NACK, GRANT_COMP: retire_ready = progress_q.rsp_sent;
      GRANT_WB_PULL: begin
        retire_ready = progress_q.rsp_sent && (!own_pull ||
            (own_arrived && (!write_needed || progress_q.handed) && !progress_q.line_owned));
      end
      GRANT_ATOMIC_DATA: begin
        retire_ready = settled && progress_q.granted && progress_q.alu_done &&
            (progress_q.alu_error || progress_q.handed) && !progress_q.line_owned;
      end
      GRANT_IO_READ, GRANT_IO_WRITE: retire_ready = progress_q.io_sent;
      default: retire_ready = 1'b0;
    endcase
  end

  always_comb begin
    view = '0;
    view.valid = valid_q;
    view.lk_state = lk_q;
    view.pulled = pulled_q;
    view.pull_eligible = valid_q && (opcode_q == REQ_WRITE_BACK) && !pulled_q && !is_io &&
        (lk_q != LK_ACTIVE);
    view.granted = progress_q.granted || owner_delivered;
    view.compack_pending = compack_expected;
    view.compack_expected = compack_expected;
    // a cluster may send a new request for the line once it has its answer,
    // which can be on its way as soon as the grant, the response or the
    // forward to it has left, so only requests unanswered until then count
    view.unanswered = valid_q && (opcode_q != REQ_WRITE_BACK) && !progress_q.granted &&
        !progress_q.rsp_sent && !(progress_q.snoop_sent && forward && !fwd_home_q);

    view.req_line = valid_q && !progress_q.line_pick &&
        (io_bind_q || (active && need_line && !progress_q.line_valid));
    view.req_snoop = active && snoop_valid_q && line_ready && !progress_q.snoop_pick;
    view.req_read = active && read_needed && line_ready && !progress_q.read_pick;
    view.req_data = active && grant_data && settled && !owner_delivered &&
        !progress_q.read_direct && data_in_line && !progress_q.data_pick;
    view.req_rsp = valid_q && !progress_q.rsp_pick &&
        (pulled_q || (active && (((grant_q == GRANT_GRANT_M) && settled) ||
                                 (grant_q == GRANT_NACK) || (grant_q == GRANT_COMP) ||
                                 ((grant_q == GRANT_WB_PULL) && line_ready))));
    // a ReadShared writes the pulled data after its DataS has left
    unique case (grant_q)
      GRANT_DATA_S: view.req_write = settled && (owner_delivered || progress_q.granted);
      GRANT_WB_PULL: view.req_write = own_arrived;
      GRANT_IO_READ: view.req_write = settled;
      GRANT_IO_WRITE: view.req_write = settled && progress_q.line_valid;
      default: view.req_write = 1'b1;
    endcase
    view.req_write = view.req_write && write_needed && active && !progress_q.write_pick;
    view.req_alu = active && (grant_q == GRANT_ATOMIC_DATA) && settled && data_in_line &&
        !progress_q.alu_pick;
    view.req_io = active && !progress_q.io_pick &&
        (((grant_q == GRANT_IO_READ) && settled && data_in_line &&
          (!write_needed || progress_q.handed)) ||
         ((grant_q == GRANT_IO_WRITE) && progress_q.handed));
    view.req_release = active && progress_q.line_owned && !progress_q.release_pick &&
        ((grant_data && owner_delivered && !cluster_data) ||
         (own_pull && own_arrived && !wb_to_mem_q) ||
         ((grant_q == GRANT_ATOMIC_DATA) && progress_q.alu_done && progress_q.alu_error));
    view.req_retire = valid_q && !progress_q.retire_pick &&
        (pulled_q ? (head && (lk_q == LK_WAIT) && progress_q.rsp_sent) : (active && retire_ready));

    view.opcode = opcode_q;
    view.requester = requester_q;
    view.partition = partition_q;
    view.txn_id = txn_id_q;
    view.offset = offset_q;
    view.amo_op = amo_op_q;
    view.amo_size = amo_size_q;
    view.io_tag = io_tag_q;
    view.bind_line = io_bind_q;
    view.bind_target = io_line_q;
    view.snoop_op = snoop_op_q;
    view.fwd_home = fwd_home_q;
    view.owner_valid = owner_valid_q;
    view.line_valid = progress_q.line_valid;
    view.line = progress_q.line;
    view.read_direct = grant_data && settled;
    view.data_op = (grant_q == GRANT_DATA_S) ? DATO_DATA_S : DATO_DATA_E;
    view.data_error = progress_q.data_error;
    view.data_release = !write_needed;
    if (pulled_q) begin
      view.rsp_op  = RSPO_WB_PULL;
      view.rsp_hid = pull_data_q ? pull_hid_q : HID_DISCARD;
    end else begin
      unique case (grant_q)
        GRANT_GRANT_M: view.rsp_op = RSPO_GRANT_M;
        GRANT_NACK: view.rsp_op = RSPO_NACK;
        GRANT_COMP: view.rsp_op = RSPO_COMP;
        default: view.rsp_op = RSPO_WB_PULL;
      endcase
      view.rsp_hid = ((grant_q == GRANT_GRANT_M) || own_pull) ? HID : HID_DISCARD;
    end
    view.write_partial = (grant_q == GRANT_IO_WRITE) && !cluster_data;
    view.write_release = (grant_q != GRANT_IO_READ);
    view.io_error = progress_q.data_error;
  end

endmodule
