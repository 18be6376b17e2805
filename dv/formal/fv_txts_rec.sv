// TX record conservation harness

`include "mto_defs.vh"

module fv_txts_rec #(
    parameter int DEPTH = 8
) (
    input logic                    clk,
    input logic                    rst,
    input logic [            63:0] s_tx_data,
    input logic [             7:0] s_tx_ctrl,
    input logic [   `MTO_TS_W-1:0] tod_la,
    input logic [  `MTO_GEN_W-1:0] tod_la_gen,
    input logic [`MTO_PSTEP_W-1:0] tod_la_pstep,
    input logic [            31:0] cfg_tx_lat,
    input logic [  `MTO_GEN_W-1:0] cfg_gen,
    input logic                    cfg_one_step_en,
    input logic                    cfg_one_step_norec,
    input logic                    fifo_pop
);

  localparam int CNT_W = 6;
  localparam int OPEN_MAX = 3;

  logic [`MTO_LEVEL_W-1:0] level;
  logic [             3:0] cnt_inc;

  mto_txts #(
      .TS_FIFO_DEPTH(DEPTH)
  ) dut (
      .clk               (clk),
      .rst               (rst),
      .s_tx_data         (s_tx_data),
      .s_tx_ctrl         (s_tx_ctrl),
      .m_tx_data         (),
      .m_tx_ctrl         (),
      .tod_la            (tod_la),
      .tod_la_gen        (tod_la_gen),
      .tod_la_pstep      (tod_la_pstep),
      .cfg_tx_lat        (cfg_tx_lat),
      .cfg_gen           (cfg_gen),
      .cfg_one_step_en   (cfg_one_step_en),
      .cfg_one_step_norec(cfg_one_step_norec),
      .m_rec_valid       (),
      .m_rec             (),
      .fifo_pop          (fifo_pop),
      .fifo_data         (),
      .fifo_level        (level),
      .cnt_inc           (cnt_inc)
  );

  // Parser outputs and the editor's commit, seen inside the path
  wire                  sof = dut.sof;
  wire                  eof = dut.eof;
  wire [`MTO_PST_W-1:0] status = dut.status;
  wire                  event_msg = dut.event_msg;
  wire                  commit = dut.commit;

  wire                  seen_inc = cnt_inc[0];
  wire                  drop_inc = cnt_inc[1];
  wire                  read_inc = cnt_inc[2];

  // Start in reset
  logic first = 1'b1;
  always_ff @(posedge clk) first <= 1'b0;

  // Follow the open frames in order, oldest in entry 0, each with its slot,
  // its edit and the norec value at its SOF
  logic [1:0] open_cnt;
  logic       held    [OPEN_MAX];
  logic       quiet   [OPEN_MAX];
  logic       norec   [OPEN_MAX];

  wire        ends = eof && open_cnt != 0;
  wire [1:0]  kept_cnt = open_cnt - 2'(ends);

  logic       kept_held [OPEN_MAX];
  logic       kept_quiet[OPEN_MAX];
  logic       kept_norec[OPEN_MAX];
  logic [1:0] slots_used;
  logic       newest_edit;

  always_comb begin
    // Drop the oldest frame at its end
    for (int k = 0; k < OPEN_MAX; k++) begin
      kept_held[k]  = ends ? (k + 1 < OPEN_MAX ? held[k+1] : 1'b0) : held[k];
      kept_quiet[k] = ends ? (k + 1 < OPEN_MAX ? quiet[k+1] : 1'b0) : quiet[k];
      kept_norec[k] = ends ? (k + 1 < OPEN_MAX ? norec[k+1] : 1'b0) : norec[k];
    end

    // Count the slots that the frames still open hold
    slots_used = '0;
    for (int k = 0; k < OPEN_MAX; k++) if (k < kept_cnt && kept_held[k]) slots_used++;

    // An edit belongs to the newest frame unless that frame ends now
    newest_edit = commit && kept_cnt != 0;
  end

  // Take the parser's contract: an end only for an open frame, no end in the
  // SOF cycle of the only open frame, and at most three frames open
  always_comb begin
    if (first) assume (rst);
    if (!rst) assume (kept_cnt + 2'(sof) <= OPEN_MAX && !(eof && open_cnt == 0));
  end

  // Count frames that must give a record, at their end
  wire              due = ends && held[0] && status == `MTO_PST_OK && event_msg && !quiet[0];

  logic [CNT_W-1:0] due_cnt;
  logic [CNT_W-1:0] seen_cnt;
  logic [CNT_W-1:0] read_cnt;
  logic [CNT_W-1:0] drop_cnt;

  always_ff @(posedge clk) begin
    if (rst) begin
      open_cnt <= '0;
      for (int k = 0; k < OPEN_MAX; k++) begin
        held[k]  <= 1'b0;
        quiet[k] <= 1'b0;
        norec[k] <= 1'b0;
      end
      due_cnt  <= '0;
      seen_cnt <= '0;
      read_cnt <= '0;
      drop_cnt <= '0;
    end else begin
      for (int k = 0; k < OPEN_MAX; k++) begin
        held[k]  <= kept_held[k];
        quiet[k] <= kept_quiet[k];
        norec[k] <= kept_norec[k];
      end

      // Mark an edited frame whose record is suppressed
      if (newest_edit && kept_held[kept_cnt-1]) quiet[kept_cnt-1] <= kept_norec[kept_cnt-1];

      // Open a frame with a slot if fewer than two are held
      if (sof) begin
        held[kept_cnt]  <= slots_used < 2;
        quiet[kept_cnt] <= 1'b0;
        norec[kept_cnt] <= cfg_one_step_norec;
      end
      open_cnt <= kept_cnt + 2'(sof);

      due_cnt  <= due_cnt + CNT_W'(due);
      seen_cnt <= seen_cnt + CNT_W'(seen_inc);
      read_cnt <= read_cnt + CNT_W'(read_inc);
      drop_cnt <= drop_cnt + CNT_W'(drop_inc);
    end
  end

  // Record in flight between the frame's end and the record FIFO
  wire       in_flight = dut.rec_valid_reg;

  // Internal FIFO state
  wire       push = dut.u_rec_fifo.u_fifo.push;
  wire       fpop = dut.u_rec_fifo.u_fifo.pop;
  wire [3:0] ram_level = 4'(dut.u_rec_fifo.u_fifo.ram_level_reg);
  wire [2:0] wr_ptr = dut.u_rec_fifo.u_fifo.wr_ptr_reg;
  wire [2:0] rd_ptr = dut.u_rec_fifo.u_fifo.rd_ptr_reg;

  // Compare each open frame with its slot bookkeeping. The held frames take
  // the slots in turn from the read slot.
  logic [OPEN_MAX-1:0] held_differs;
  logic [OPEN_MAX-1:0] quiet_differs;
  logic                slot;

  always_comb begin
    slot = dut.slot_rd_reg;
    for (int k = 0; k < OPEN_MAX; k++) begin
      held_differs[k]  = k < open_cnt && dut.held_reg[2'(dut.eof_num_reg+k)] != held[k];
      quiet_differs[k] = k < open_cnt && held[k] && dut.slot_quiet_reg[slot] != quiet[k];
      if (held[k]) slot = !slot;
    end
  end

  // Remember whether the last SOF took a slot
  logic last_held;

  always_ff @(posedge clk) begin
    if (rst) last_held <= 1'b0;
    else if (sof) last_held <= slots_used < 2;
  end

  always_ff @(posedge clk) begin
    if (!rst && !first) begin
      // Frames due equal records read, dropped, held and in flight
      a_conserve : assert (due_cnt == read_cnt + drop_cnt + CNT_W'(level) + CNT_W'(in_flight));
      a_offered : assert (due_cnt == seen_cnt + CNT_W'(in_flight));

      // No pop from an empty FIFO and no write to a full one
      a_pop_filled : assert (!fpop || level != 0);
      a_push_room : assert (!push || level < DEPTH);
      a_drop_full : assert (!drop_inc || level == DEPTH);
      a_level_range : assert (level <= DEPTH);

      // Keep the slot bookkeeping in step with the frames
      a_open : assert (2'(dut.sof_num_reg - dut.eof_num_reg) == open_cnt);
      a_held : assert (held_differs == '0);
      a_slots : assert (dut.slot_cnt_reg == 2'(held[0] && open_cnt > 0) +
                        2'(held[1] && open_cnt > 1) + 2'(held[2] && open_cnt > 2));
      a_quiet : assert (quiet_differs == '0);
      if (open_cnt != 0) a_norec : assert (dut.norec_reg == norec[open_cnt-1]);
      if (open_cnt != 0) a_last_held : assert (last_held == held[open_cnt-1]);

      // Edit only a frame that took a slot
      a_edit_en : assert (!dut.u_edit.front_en_reg || last_held);
      a_edit_cand : assert (!dut.u_edit.front_cand_reg || dut.u_edit.front_en_reg);
      a_slot_max : assert (dut.slot_cnt_reg <= 2);
      a_slot_ring : assert (1'(dut.slot_wr_reg - dut.slot_rd_reg) == dut.slot_cnt_reg[0]);

      // Keep the FIFO's head, stage and RAM in step with its level
      a_head_valid : assert (dut.u_rec_fifo.u_fifo.head_valid_reg == (level != 0));
      a_stage_valid : assert (dut.u_rec_fifo.u_fifo.stage_valid_reg == (level > 1));
      a_ram_level : assert (ram_level == ((level > 2) ? level - 2 : 0));
      a_ram_ptrs : assert (3'(wr_ptr - rd_ptr) == 3'(ram_level) || ram_level == DEPTH);
    end
  end

  // Reach a record, a drop at a full FIFO and a suppressed edited frame
  always_ff @(posedge clk) begin
    if (!rst && !first) begin
      c_record : cover (read_inc);
      c_drop : cover (drop_inc);
      c_quiet : cover (ends && held[0] && quiet[0] && status == `MTO_PST_OK && event_msg);
      c_three : cover (open_cnt == 3);
    end
  end

endmodule
