// Record, reservation and counter properties of one array's fail capture.
module tmb_fail_capture_checker
  import tmb_pkg::*;
#(
    parameter  int KEY_BITS   = 20,
    parameter  bit ECC        = 1'b0,
    localparam int COUNT_BITS = $clog2(FAIL_FIFO_DEPTH + 1),
    localparam int INDEX_BITS = $clog2(FAIL_FIFO_DEPTH)
) (
    input logic                  clk,
    input logic                  rst,
    input logic                  clear,
    input logic                  diagnosis,
    input logic                  cmp_valid,
    input logic                  main_record,
    input logic                  spare_record,
    input logic [           1:0] accepted,
    input logic [           1:0] lost,
    input logic [           1:0] lost_late,
    input logic [COUNT_BITS-1:0] popped,
    input logic [COUNT_BITS-1:0] count,
    input logic [COUNT_BITS-1:0] reserved,
    input logic [           1:0] reserve,
    input logic [           1:0] resolved,
    input logic [COUNT_BITS-1:0] free_slots,
    input logic                  halt,
    input logic [  KEY_BITS-1:0] main_key,
    input logic [  KEY_BITS-1:0] spare_key,
    input logic [INDEX_BITS-1:0] read_offset,
    input logic [  KEY_BITS-1:0] read_key,
    input logic [          15:0] fail_reads,
    input logic [          15:0] fail_rows,
    input logic [          15:0] fail_cols,
    input logic [          15:0] dropped,

    // ECC-view records
    input logic                                  cmp_ecc_view,
    input ecc_code_status_t [MAX_CODE_WORDS-1:0] read_detail,
    input logic             [     WORD_BITS-1:0] read_head
);

  localparam logic [15:0] COUNTER_MAX = 16'hFFFF;

  // RECORD ORDER MODEL
  // An independent queue of record keys, head at index 0, kept in step with the FIFO.
  logic [KEY_BITS-1:0] model_key[FAIL_FIFO_DEPTH];
  logic [COUNT_BITS-1:0] model_count;

  always_ff @(posedge clk) begin
    if (rst || clear) begin
      model_count <= '0;
    end else begin
      logic [KEY_BITS-1:0] next_key[FAIL_FIFO_DEPTH];
      int kept;
      kept = int'(model_count) - int'(popped);
      for (int i = 0; i < FAIL_FIFO_DEPTH; i++) begin
        next_key[i] = (i + int'(popped) < FAIL_FIFO_DEPTH) ? model_key[i+int'(popped)] : '0;
      end
      if (accepted != 2'd0 && kept < FAIL_FIFO_DEPTH) begin
        next_key[kept] = main_record ? main_key : spare_key;
      end
      if (accepted == 2'd2 && kept + 1 < FAIL_FIFO_DEPTH) begin
        next_key[kept+1] = spare_key;
      end
      model_key   <= next_key;
      model_count <= COUNT_BITS'(kept + int'(accepted));
    end
  end

  // FIFO BOUNDS AND RECORD ORDER
  assert property (@(posedge clk) disable iff (rst) count <= COUNT_BITS'(FAIL_FIFO_DEPTH))
  else $error("fail capture: FIFO above its depth");

  assert property (@(posedge clk) disable iff (rst || clear) popped <= count)
  else $error("fail capture: more records removed than held");

  assert property (@(posedge clk) disable iff (rst) model_count == count)
  else $error("fail capture: record lost or duplicated");

  assert property (@(posedge clk) disable iff (rst)
      COUNT_BITS'(read_offset) < count |-> read_key == model_key[read_offset])
  else $error("fail capture: record content or order differs");

  assert property (@(posedge clk) disable iff (rst || clear)
      2'(main_record) + 2'(spare_record) == accepted + lost)
  else $error("fail capture: record neither stored nor counted as dropped");

  // DROPPED COUNT
  assert property (@(posedge clk) disable iff (rst || clear) 1'b1 |=> lost_late == $past(lost))
  else $error("fail capture: lost records not carried to the counter");

  assert property (@(posedge clk) disable iff (rst || clear) 1'b1 |=> 32'(dropped) == ((32'($past(
      dropped
  )) + 32'($past(
      lost_late
  )) > 32'(COUNTER_MAX)) ? 32'(COUNTER_MAX) : 32'($past(
      dropped
  )) + 32'($past(
      lost_late
  ))))
  else $error("fail capture: dropped counter differs from the lost records");

  // DIAGNOSIS MODE
  assert property (@(posedge clk) disable iff (rst || clear) diagnosis |-> lost == 2'd0)
  else $error("fail capture: record dropped in diagnosis mode");

  assert property (@(posedge clk) disable iff (rst || clear)
      diagnosis |-> 32'(count) + 32'(reserved) <= FAIL_FIFO_DEPTH)
  else $error("fail capture: reservations exceed the free room");

  assert property (@(posedge clk) disable iff (rst || clear) 4'(resolved) <= reserved)
  else $error("fail capture: compare result without a reservation");

  // Every reservation belongs to an issued read, whose compare follows within the loop bound
  assert property (@(posedge clk) disable iff (rst || clear) reserved != '0 |-> ##[0:15] cmp_valid)
  else $error("fail capture: reservation never resolved");

  assert property (@(posedge clk) disable iff (rst || clear) !diagnosis |-> reserve == 2'd0)
  else $error("fail capture: reservation in production mode");

  assert property (@(posedge clk) disable iff (rst)
      32'(free_slots) + 32'(count) + 32'(reserved) == FAIL_FIFO_DEPTH)
  else $error("fail capture: free slots out of step");

  // HALT
  assert property (@(posedge clk) disable iff (rst) halt |-> $past(cmp_valid))
  else $error("fail capture: halt without a compare result");

  // COUNTERS
  assert property (@(posedge clk) disable iff (rst) !$past(
      clear
  ) && $past(
      fail_reads
  ) == COUNTER_MAX |-> fail_reads == COUNTER_MAX)
  else $error("fail capture: failing-read counter wrapped");

  assert property (@(posedge clk) disable iff (rst) !$past(
      clear
  ) && $past(
      fail_rows
  ) == COUNTER_MAX |-> fail_rows == COUNTER_MAX)
  else $error("fail capture: failing-row counter wrapped");

  assert property (@(posedge clk) disable iff (rst) !$past(
      clear
  ) && $past(
      dropped
  ) == COUNTER_MAX |-> dropped == COUNTER_MAX)
  else $error("fail capture: dropped counter wrapped");

  assert property (@(posedge clk) disable iff (rst) !$past(
      clear
  ) |-> fail_reads >= $past(
      fail_reads
  ) && fail_rows >= $past(
      fail_rows
  ) && dropped >= $past(
      dropped
  ))
  else $error("fail capture: counter decreased without a clear");

  assert property (@(posedge clk) disable iff (rst) fail_cols <= 16'(MAX_PHYS_BITS))
  else $error("fail capture: more failing columns than columns");

  assert property (@(posedge clk) disable iff (rst || clear)
      (main_record || spare_record) && fail_reads != COUNTER_MAX |=> fail_reads != '0)
  else $error("fail capture: fail not counted");


  // ECC-VIEW RECORDS
  // The keys carry each record's code word detail, so the order model above also checks that the
  // detail travels with its record.
  // verilator lint_off UNUSEDSIGNAL
  record_head_t head;  // the other fields are checked through the keys
  // verilator lint_on UNUSEDSIGNAL

  assign head = record_head_t'(read_head);

  assert property (@(posedge clk) disable iff (rst)
      head.ecc_result == {read_detail[1].result, read_detail[0].result} && head.reserved == '0)
  else $error("fail capture: record head differs from its stored code word results");

  if (ECC) begin : g_ecc
    assert property (@(posedge clk) disable iff (rst) cmp_valid && cmp_ecc_view |-> !spare_record)
    else $error("fail capture: spare-row record in the ECC view");
  end else begin : g_plain
    assert property (@(posedge clk) disable iff (rst)
        read_detail == '0 && !(cmp_valid && cmp_ecc_view))
    else $error("fail capture: code word detail on an array without ECC");
  end

  // FORMAL PROOF PROPERTIES
  // Reads in diagnosis mode are issued only against free slots, so no record is ever dropped
  assert property (@(posedge clk) disable iff (rst || clear) diagnosis |-> lost == 2'd0)
  else $error("fail capture: record dropped in diagnosis mode");

  assert property (@(posedge clk) disable iff (rst || clear)
      diagnosis && (reserve != 2'd0) |-> COUNT_BITS'(reserve) <= free_slots)
  else $error("fail capture: read issued in diagnosis mode without a free slot");
endmodule

bind tmb_fail_slot tmb_fail_capture_checker #(
    .KEY_BITS(ELEMENT_BITS + OP_INDEX_BITS + 1 + ROW_BITS + DETAIL_BITS),
    .ECC     (ECC_RECORDS)
) fail_capture_checker (
    .clk(clk),
    .rst(rst),
    .clear(clear),
    .diagnosis(diagnosis),
    .cmp_valid(cmp.valid),
    .main_record(main_record),
    .spare_record(spare_record),
    .accepted(accepted),
    .lost(lost),
    .lost_late(lost_late),
    .popped(clear ? '0 : popped),
    .count(count),
    .reserved(reserved),
    .reserve(feedback.reserve),
    .resolved(resolved),
    .free_slots(feedback.free_slots),
    .halt(feedback.halt),
    .main_key({
      main_entry.element,
      main_entry.op,
      main_entry.spare,
      main_entry.row,
      (ECC_RECORDS && main_record && cmp.ecc_view) ? cmp.ecc_code : DETAIL_BITS'(0)
    }),
    .spare_key({
      spare_entry.element, spare_entry.op, spare_entry.spare, spare_entry.row, DETAIL_BITS'(0)
    }),
    .read_offset(read_offset),
    .read_key({read_entry.element, read_entry.op, read_entry.spare, read_entry.row, read_detail}),
    .fail_reads(fail_reads),
    .fail_rows(fail_rows),
    .fail_cols(fail_cols),
    .dropped(dropped),
    .cmp_ecc_view(cmp.ecc_view),
    .read_detail(read_detail),
    .read_head(record_words[0])
);
