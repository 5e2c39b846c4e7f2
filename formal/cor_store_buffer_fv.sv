// Store buffer proof harness

module cor_store_buffer_fv
  import cor_pkg::*;
  import cor_lsu_pkg::*;
#(
    parameter  int unsigned NUM_MEM = 2,
    parameter  int unsigned ENTRIES = 8,
    parameter  int unsigned VALUE_W = 4,
    localparam int unsigned IDX_W   = $clog2(ENTRIES),
    localparam int unsigned CNT_W   = IDX_W + 1
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   step_i,
    input logic                   pause_i,
    input logic     [NUM_MEM-1:0] alloc_i,
    input sb_kind_t [NUM_MEM-1:0] alloc_kind_i,
    input cw32_t    [NUM_MEM-1:0] alloc_meta_i,
    input cw32_t    [NUM_MEM-1:0] alloc_data_i,
    input logic                   alloc_step_i,
    input logic     [NUM_MEM-1:0] commit_i,
    input logic                   flush_i,
    input logic     [  CNT_W-1:0] inflight_i,
    input logic                   pop_i,
    input logic                   fix_i,
    input logic     [  IDX_W-1:0] fix_idx_i,
    input logic                   track_i,
    input logic     [NUM_MEM-1:0] track_port_i
);

  logic                    sb_stall;
  logic                    empty;
  logic                    uncommitted;
  sb_view_t  [ENTRIES-1:0] view;
  logic      [  IDX_W-1:0] tail;
  logic                    meta_err;
  logic                    head_ready;
  logic                    head_device;
  waddr_t                  head_waddr;
  strb_t                   head_strb;
  cw32_t                   head_meta;
  cw32_t                   head_data;
  mem_size_e               head_size;
  logic                    head_machine;
  logic                    head_lost;

  cor_store_buffer #(
      .NUM_MEM(NUM_MEM),
      .ENTRIES(ENTRIES)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .step_i        (step_i),
      .pause_i       (pause_i),
      .alloc_i       (alloc_i),
      .alloc_kind_i  (alloc_kind_i),
      .alloc_meta_i  (alloc_meta_i),
      .alloc_data_i  (alloc_data_i),
      .alloc_step_i  (alloc_step_i),
      .commit_i      (commit_i),
      .flush_i       (flush_i),
      .inflight_i    (inflight_i),
      .sb_stall_o    (sb_stall),
      .empty_o       (empty),
      .uncommitted_o (uncommitted),
      .view_o        (view),
      .tail_o        (tail),
      .meta_err_o    (meta_err),
      .head_ready_o  (head_ready),
      .head_device_o (head_device),
      .head_waddr_o  (head_waddr),
      .head_strb_o   (head_strb),
      .head_meta_o   (head_meta),
      .head_data_o   (head_data),
      .head_size_o   (head_size),
      .head_machine_o(head_machine),
      .head_lost_o   (head_lost),
      .pop_i         (pop_i),
      .fix_i         (fix_i),
      .fix_idx_i     (fix_idx_i)
  );

  // Start in reset
  logic init_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b1;
  end

  // Shadow queue: allocated, committed and drained entries counted in program order
  logic [CNT_W-1:0] tail_q;
  logic [CNT_W-1:0] cmt_q;
  logic [CNT_W-1:0] head_q;
  logic [CNT_W-1:0] used;
  logic [CNT_W-1:0] pending;
  logic [CNT_W-1:0] num_alloc;
  logic [CNT_W-1:0] num_commit;
  logic [CNT_W-1:0] cmt_next;

  always_comb begin
    num_alloc  = '0;
    num_commit = '0;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      num_alloc  = num_alloc + CNT_W'(alloc_i[m]);
      num_commit = num_commit + CNT_W'(commit_i[m]);
    end
  end

  assign used     = tail_q - head_q;
  assign pending  = tail_q - cmt_q;
  assign cmt_next = cmt_q + num_commit;

  // Constrain the inputs to the pipeline's rules: issue stalls before the buffer overflows,
  // WB commits only allocated stores, a flush allocates nothing, and the drain and device
  // sequencers pop a ready head only. Allocated codewords are clean, hold narrow values and
  // ask for no correction, so that every entry keeps the exact codeword it was given.
  always_comb begin
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      assume (alloc_meta_i[m][XLEN-1:VALUE_W] == '0 && alloc_data_i[m][XLEN-1:VALUE_W] == '0);
      assume (alloc_meta_i[m] == cor_secded_pkg::secded39_encode(alloc_meta_i[m][XLEN-1:0]));
      assume (alloc_data_i[m] == cor_secded_pkg::secded39_encode(alloc_data_i[m][XLEN-1:0]));
    end
    assume (!fix_i);
    if (!init_q) begin
      assume (!rst_ni);
    end
    if (rst_ni) begin
      assume (used + num_alloc <= CNT_W'(ENTRIES));
      assume (num_commit <= pending);
      assume (!(flush_i && alloc_i != '0));
      assume (!pop_i || head_ready);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
      cmt_q  <= '0;
      head_q <= '0;
    end else begin
      tail_q <= flush_i ? cmt_next : tail_q + num_alloc;
      cmt_q  <= cmt_next;
      head_q <= head_q + CNT_W'(pop_i);
    end
  end

  // Follow one chosen store from its allocation to its drain or its removal
  logic              track_q;
  logic  [CNT_W-1:0] track_pos_q;
  logic              track_cmt_q;
  logic              track_device_q;
  cw32_t             track_meta_q;
  cw32_t             track_data_q;
  logic              track_take;
  logic  [CNT_W-1:0] track_pos;
  cw32_t             track_meta_cw;
  cw32_t             track_data_cw;
  logic              track_sel;
  logic              track_now_cmt;
  logic  [IDX_W-1:0] track_idx;

  always_comb begin
    track_take    = 1'b0;
    track_pos     = tail_q;
    track_meta_cw = alloc_meta_i[0];
    track_data_cw = alloc_data_i[0];
    track_sel     = alloc_kind_i[0].device;
    for (int unsigned m = 0; m < NUM_MEM; m++) begin
      if (alloc_i[m] && track_port_i[m] && !track_take) begin
        track_take    = 1'b1;
        track_meta_cw = alloc_meta_i[m];
        track_data_cw = alloc_data_i[m];
        track_sel     = alloc_kind_i[m].device;
      end else if (alloc_i[m] && !track_take) begin
        track_pos = track_pos + 1'b1;
      end
    end
    track_take = track_take && track_i && !track_q;
  end

  assign track_now_cmt = track_cmt_q || (CNT_W'(track_pos_q - cmt_q) < num_commit);
  assign track_idx = track_pos_q[IDX_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      track_q     <= 1'b0;
      track_cmt_q <= 1'b0;
    end else if (track_take) begin
      track_q        <= 1'b1;
      track_cmt_q    <= 1'b0;
      track_pos_q    <= track_pos;
      track_device_q <= track_sel;
      track_meta_q   <= track_meta_cw;
      track_data_q   <= track_data_cw;
    end else if (track_q) begin
      track_cmt_q <= track_now_cmt;
      if ((pop_i && head_q == track_pos_q) || (flush_i && !track_now_cmt)) begin
        track_q <= 1'b0;
      end
    end
  end

  // Pointers, occupancy and commit state match the shadow queue
  always_comb begin
    if (rst_ni) begin
      tail_matches : assert (tail == tail_q[IDX_W-1:0]);
      empty_matches : assert (empty == (used == '0));
      uncommitted_matches : assert (uncommitted == (pending != '0));
      drain_committed : assert (!head_ready || cmt_q != head_q);
    end
  end

  // The chosen store stays in its entry, unchanged, until it drains in order
  always_comb begin
    if (rst_ni && track_q) begin
      kept_in_window : assert (CNT_W'(track_pos_q - head_q) < used);
      kept_visible : assert (track_device_q || view[track_idx].valid);
      kept_data : assert (view[track_idx].data_cw == track_data_q);
      if (head_q == track_pos_q) begin
        head_meta_kept : assert (head_meta == track_meta_q);
        head_data_kept : assert (head_data == track_data_q);
        head_kind_kept : assert (head_device == track_device_q);
        head_only_committed : assert (!head_ready || track_cmt_q);
      end
    end
  end

  logic [ENTRIES-1:0][IDX_W-1:0] offset;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      offset[i] = IDX_W'(i) - head_q[IDX_W-1:0];
    end
  end

  // Hold the unit's voted state to the shadow queue, so that induction closes
  always_comb begin
    if (rst_ni) begin
      copies_agree :
      assert (dut.head_q[0] == dut.head_q[1] && dut.head_q[0] == dut.head_q[2]
                             && dut.tail_q[0] == dut.tail_q[1] && dut.tail_q[0] == dut.tail_q[2]
                             && dut.cmt_q[0] == dut.cmt_q[1] && dut.cmt_q[0] == dut.cmt_q[2]
                             && dut.valid_q[0] == dut.valid_q[1] && dut.valid_q[0] == dut.valid_q[2]
                             && dut.committed_q[0] == dut.committed_q[1]
                             && dut.committed_q[0] == dut.committed_q[2]
                             && dut.kind_q[0] == dut.kind_q[1] && dut.kind_q[0] == dut.kind_q[2]);
      pointers_agree : assert (dut.head == head_q && dut.tail == tail_q && dut.cmt == cmt_q);
      for (int unsigned i = 0; i < ENTRIES; i++) begin
        assert (dut.valid[i] == (CNT_W'(offset[i]) < used));
        assert (dut.committed[i] == (CNT_W'(offset[i]) < CNT_W'(cmt_q - head_q)));
      end
      if (track_q) begin
        track_clean :
        assert (track_meta_q == cor_secded_pkg::secded39_encode(
            track_meta_q[XLEN-1:0]
        ) && track_meta_q[XLEN-1:VALUE_W] == '0);
        track_cmt_agrees :
        assert (track_cmt_q == (CNT_W'(track_pos_q - head_q) < CNT_W'(cmt_q - head_q)));
        track_kind_kept : assert (dut.kind[track_idx].device == track_device_q);
        track_meta_kept : assert (dut.meta_q[track_idx] == track_meta_q);
      end
    end
  end

  // A flush leaves only committed stores
  always_ff @(posedge clk_i) begin
    if (init_q && rst_ni && $past(rst_ni) && $past(flush_i)) begin
      flush_leaves_committed : assert (!uncommitted);
    end
  end

  // Reach the drain of the chosen store, and a flush that keeps it
  always_comb begin
    if (rst_ni) begin
      reach_drain : cover (track_q && pop_i && head_q == track_pos_q);
      reach_flush_kept : cover (track_q && track_cmt_q && flush_i && pending != '0);
    end
  end

endmodule
