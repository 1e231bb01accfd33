module tmb_fail_slot_props
  import tmb_pkg::*;
  import tmb_build_pkg::*;
#(
    parameter int SLOT = 3
) (
    input logic                           clk,
    input logic                           rst,
    input logic                           clear,
    input logic [                    1:0] reserve,
    input logic                           cmp_valid,
    input logic [       ELEMENT_BITS-1:0] cmp_element,
    input logic [      OP_INDEX_BITS-1:0] cmp_op,
    input logic [           ROW_BITS-1:0] cmp_row,
    input logic                           cmp_main_fail,
    input logic [      MAX_PHYS_BITS-1:0] cmp_main_syndrome,
    input logic                           cmp_spare_valid,
    input logic                           cmp_spare_fail,
    input logic [      MAX_PHYS_BITS-1:0] cmp_spare_syndrome,
    input logic                           pop,
    input logic [                    3:0] pop_count,
    input logic [                    2:0] read_record,
    input logic [                    2:0] read_word,
    input logic [                    5:0] tracked_pick
);

  localparam int PHYS_BITS = SLOT_WIDTH[SLOT] + 2;
  localparam int SERIAL_BITS = 6;

  tmb_cmp_if cmp ();
  tmb_fail_fb_if feedback ();
  word_t read_data;
  logic [3:0] occupancy;
  logic [15:0] fail_reads;
  logic [15:0] fail_rows;
  logic [15:0] fail_cols;
  logic [15:0] dropped;

  assign cmp.valid = cmp_valid;
  assign cmp.element = cmp_element;
  assign cmp.op = cmp_op;
  assign cmp.row = cmp_row;
  assign cmp.spare_hit = 1'b0;
  assign cmp.last = 1'b0;
  assign cmp.bp_pending = '0;
  assign cmp.main_fail = cmp_main_fail;
  assign cmp.main_syndrome = cmp_main_syndrome;
  assign cmp.spare_valid = cmp_spare_valid;
  assign cmp.spare_fail = cmp_spare_fail;
  assign cmp.spare_syndrome = cmp_spare_syndrome;
  assign cmp.read_data = '0;
  assign feedback.reserve = reserve;

  tmb_fail_slot #(
      .SLOT   (SLOT),
      .NODE_ID(0)
  ) dut (
      .clk          (clk),
      .rst          (rst),
      .cmp          (cmp),
      .feedback     (feedback),
      .diagnosis    (1'b1),
      .stop_on_fail (1'b0),
      .clear        (clear),
      .bp_select    ('0),
      .bp_data_value('0),
      .bp_data_mask ('0),
      .pop          (pop),
      .pop_count    (pop_count),
      .read_record  (read_record),
      .read_word    (read_word),
      .read_data    (read_data),
      .occupancy    (occupancy),
      .fail_reads   (fail_reads),
      .fail_rows    (fail_rows),
      .fail_cols    (fail_cols),
      .dropped      (dropped)
  );

  // RESET AT START
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (rst);
    end
  end

  // SEQUENCER AND READER CONTRACT
  // Reads are issued only against free slots, and each compare resolves the slots of one read,
  // two when the spare row is read with it. A clear comes only with no read in flight.
  logic [4:0] in_flight;  // slots reserved and not yet resolved
  logic [1:0] resolving;

  assign resolving = cmp_valid ? (cmp_spare_valid ? 2'd2 : 2'd1) : 2'd0;

  always_comb begin
    if (started && !rst) begin
      assume (5'(reserve) <= 5'(feedback.free_slots));
      assume (5'(resolving) <= in_flight);
      assume (!pop || pop_count <= occupancy);
      if (clear) begin
        assume (in_flight == '0 && reserve == '0 && !cmp_valid);
      end
      if (!cmp_spare_valid) begin
        assume (!cmp_spare_fail);
      end
      assume (cmp_main_syndrome[MAX_PHYS_BITS-1:PHYS_BITS] == '0);
      assume (cmp_spare_syndrome[MAX_PHYS_BITS-1:PHYS_BITS] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      in_flight <= '0;
    end else begin
      in_flight <= in_flight + 5'(reserve) - 5'(resolving);
    end
  end

  // TRACKED RECORD
  // Records are numbered in issue order since the last reset or clear, the main row's before the
  // spare row's of one compare.
  logic [SERIAL_BITS-1:0] tracked_serial;
  logic [SERIAL_BITS-1:0] pushes;
  logic [SERIAL_BITS-1:0] pops;
  logic [SERIAL_BITS-1:0] tracked_age;
  logic [ELEMENT_BITS-1:0] tracked_element;
  logic [OP_INDEX_BITS-1:0] tracked_op;
  logic [PHYS_BITS-1:0] tracked_syndrome;
  logic tracked_in;
  logic tracked_out;
  logic main_record;
  logic spare_record;
  logic [1:0] records;
  logic [SERIAL_BITS-1:0] removed;

  // Picked by the solver at reset and held
  always_ff @(posedge clk) begin
    if (rst) begin
      tracked_serial <= tracked_pick;
    end
  end

  assign main_record = cmp_valid && cmp_main_fail;
  assign spare_record = cmp_valid && cmp_spare_valid && cmp_spare_fail;
  assign records = 2'(main_record) + 2'(spare_record);
  assign removed = pop ? SERIAL_BITS'(pop_count) : '0;
  assign tracked_age = tracked_serial - pops;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      pushes <= '0;
      pops <= '0;
      tracked_in <= 1'b0;
      tracked_out <= 1'b0;
    end else begin
      pushes <= pushes + SERIAL_BITS'(records);
      pops   <= pops + removed;
      if (!tracked_in && main_record && pushes == tracked_serial) begin
        tracked_in       <= 1'b1;
        tracked_element  <= cmp_element;
        tracked_op       <= cmp_op;
        tracked_syndrome <= cmp_main_syndrome[PHYS_BITS-1:0];
      end
      if (!tracked_in && spare_record && pushes + SERIAL_BITS'(main_record) == tracked_serial) begin
        tracked_in       <= 1'b1;
        tracked_element  <= cmp_element;
        tracked_op       <= cmp_op;
        tracked_syndrome <= cmp_spare_syndrome[PHYS_BITS-1:0];
      end
      if (tracked_in && !tracked_out && tracked_age < removed) begin
        tracked_out <= 1'b1;
      end
    end
  end

  // Serials wrap, so the tracked record is the first one written with its serial
  always_comb begin
    if (started && !rst && tracked_in && !clear) begin
      assume (!(records != 2'd0 && (pushes == tracked_serial ||
                                    (records == 2'd2 && pushes + 1'b1 == tracked_serial))));
    end
  end

  // PROPERTIES
  logic [3:0] held;

  assign held = 4'(pushes - pops);

  always_ff @(posedge clk) begin
    if (started && !rst) begin
      // Slots are never promised twice, so no record is ever dropped
      assert (dropped == '0);
      assert (occupancy == held);
      assert (5'(feedback.free_slots) + 5'(occupancy) + in_flight == 5'(FAIL_FIFO_DEPTH));

      // The tracked record is read back unchanged at its place in issue order
      if (tracked_in && !tracked_out) begin
        assert (tracked_age < SERIAL_BITS'(occupancy));
        if (SERIAL_BITS'(read_record) == tracked_age && read_word == 3'd0) begin
          assert (record_head_t'(read_data).element == tracked_element);
          assert (record_head_t'(read_data).op == tracked_op);
        end
        if (SERIAL_BITS'(read_record) == tracked_age && read_word == 3'd2) begin
          assert (read_data == WORD_BITS'(tracked_syndrome));
        end
      end
    end
  end

  // REACH
  always_ff @(posedge clk) begin
    if (started && !rst) begin
      cover (occupancy == 4'(FAIL_FIFO_DEPTH) && feedback.free_slots == '0);
      cover (tracked_out && tracked_serial == SERIAL_BITS'(9));
    end
  end

endmodule
