// =============================================================================
// isl_rx_port_checker.sv : assertions for the port receiver
// =============================================================================

`include "isl_defs.vh"

module isl_rx_port_checker (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  fifo_open,
    input wire                  m_valid,
    input wire [`ISL_RXE_W-1:0] m_entry,
    input wire                  item_valid,
    input wire [           1:0] item_type,
    input wire                  hold_valid,
    input wire [           1:0] hold_type,
    input wire [           2:0] state,
    input wire [`ISL_LEN_W-1:0] count,
    input wire [`ISL_LEN_W-1:0] max_len,
    input wire                  wait_valid,
    input wire                  waited,
    input wire                  cfg_valid,
    input wire                  check_item,
    input wire                  key_reached,
    input wire                  restart,
    input wire                  adopt
);

  localparam [1:0] ITEM_HDR = 2'd0;
  localparam [1:0] ITEM_DATA = 2'd1;
  localparam [1:0] ITEM_END = 2'd2;
  localparam [1:0] ITEM_LINE = 2'd3;
  localparam [2:0] STATE_IDLE = 3'd0;
  localparam [2:0] STATE_DISCARD = 3'd2;
  localparam [2:0] STATE_LATE_START = 3'd3;
  localparam [2:0] STATE_LATE_END = 3'd4;
  localparam [2:0] STATE_LATE_LINE = 3'd5;

  wire [           1:0] entry_type = m_entry[`ISL_RXE_TYPE];
  wire [           3:0] nbytes = m_entry[`ISL_RXD_NBYTES];
  wire                  last = m_entry[`ISL_RXD_LAST];
  wire [`ISL_LEN_W-1:0] length = m_entry[`ISL_RXD_LEN];

  wire                  write_start = m_valid && (entry_type == `ISL_RXT_START);
  wire                  write_data = m_valid && (entry_type == `ISL_RXT_DATA);
  wire                  write_line = m_valid && (entry_type == `ISL_RXT_LINE);

  // -------------------------------------------------------------------------
  // Entry stream
  // -------------------------------------------------------------------------
  reg                   inside_reg;
  reg  [`ISL_TAG_W-1:0] start_tag_reg;
  always @(posedge clk) begin
    if (write_start) start_tag_reg <= m_entry[`ISL_RXE_TAG];
  end

  always @(posedge clk) begin
    if (!rst_n || !fifo_open) begin
      inside_reg <= 1'b0;
    end else if (write_start) begin
      inside_reg <= 1'b1;
    end else if (write_data && last) begin
      inside_reg <= 1'b0;
    end
  end

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({m_valid, fifo_open, cfg_valid}))
  else $error("control output or input unknown");

  a_entry_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> !$isunknown(m_entry))
  else $error("entry unknown while written");

  a_quiet_after_reset :
  assert property (@(posedge clk) !rst_n |=> !m_valid)
  else $error("entry written in the cycle after a reset cycle");

  a_open_only :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> fifo_open)
  else $error("entry written while the FIFO is closed");

  a_type_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> entry_type != 2'd3)
  else $error("unused entry type");

  a_start_outside :
  assert property (@(posedge clk) disable iff (!rst_n) (write_start || write_line) |-> !inside_reg)
  else $error("START or LINE inside an mPacket");

  a_data_inside :
  assert property (@(posedge clk) disable iff (!rst_n) write_data |-> inside_reg)
  else $error("DATA outside an mPacket");

  a_data_follows :
  assert property (@(posedge clk) disable iff (!rst_n) (write_start || (write_data && !last)) |=>
        (!fifo_open || write_data))
  else $error("mPacket entries not back to back");

  a_full_words :
  assert property (@(posedge clk) disable iff (!rst_n) (write_data && !last) |-> nbytes == 4'd8)
  else $error("DATA before the last with fewer than eight octets");

  a_octet_count :
  assert property (@(posedge clk) disable iff (!rst_n) write_data |-> nbytes <= 4'd8)
  else $error("DATA with more than eight octets");

  a_data_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_data |-> m_entry[`ISL_RXE_TAG] == start_tag_reg)
  else $error("DATA entry with another apply tag than its START");

  a_last_length :
  assert property (@(posedge clk) disable iff (!rst_n) (write_data && last) |-> length >= {10'd0, nbytes})
  else $error("length below the octets of the last entry");

  // -------------------------------------------------------------------------
  // Internal item stream
  // -------------------------------------------------------------------------
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) state <= STATE_LATE_LINE)
  else $error("delineation in an unused state");

  // a start received without data: header, empty end, then the next one or
  // the search
  a_late_sequence :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_LATE_START |=> state == STATE_LATE_END)
  else $error("late start not followed by its end");

  a_late_after :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == STATE_LATE_END || state == STATE_LATE_LINE) |=>
      (state == STATE_LATE_START || state == STATE_LATE_LINE || state == STATE_DISCARD ||
       state == STATE_IDLE))
  else $error("late end not followed by a late start, the event of discarded starts, a discard or idle");

  a_line_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_LATE_LINE |-> !wait_valid ##1 state != STATE_LATE_LINE)
  else $error("event of discarded starts with a start waiting or twice in a row");

  a_line_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_LATE_LINE |=> item_valid && item_type == ITEM_LINE)
  else $error("event of discarded starts without its line item");

  a_wait_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_LATE_END && wait_valid |=> state == STATE_LATE_START && waited)
  else $error("waiting start not handed over right after the one before it");

  a_wait_only_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      wait_valid |-> (state == STATE_LATE_START || state == STATE_LATE_END))
  else $error("start waiting outside a late delivery");

  a_late_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_LATE_START |=> item_valid && item_type == ITEM_HDR ##1 item_valid && item_type == ITEM_END)
  else $error("late start without its header and end items");

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= max_len)
  else $error("data count past the maximum length");

  a_max_floor :
  assert property (@(posedge clk) disable iff (!rst_n) max_len >= 14'd64)
  else $error("maximum length below 64");

  // Items reach the check stage in time order, and an adoption without an
  // item waits until every item in flight lies past the key, so no item
  // short of the key takes a word other than by the restart.
  a_adopt_past_key :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_item && !key_reached && !restart |-> !adopt)
  else $error("item short of the key of the word it adopted");

  a_item_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
        (hold_valid && (hold_type == ITEM_HDR || hold_type == ITEM_DATA)) |->
        (item_valid && (item_type == ITEM_DATA || item_type == ITEM_END)))
  else $error("header or data item not followed by data or end");

  c_start_written :
  cover property (@(posedge clk) disable iff (!rst_n) write_start);

  c_line_written :
  cover property (@(posedge clk) disable iff (!rst_n) write_line);

  c_wait_first :
  cover property (@(posedge clk) disable iff (!rst_n) state == STATE_LATE_START && !waited ##1 wait_valid);

  c_wait_second :
  cover property (@(posedge clk) disable iff (!rst_n)
      state == STATE_LATE_START && !waited ##1 !wait_valid ##1 wait_valid);

  c_discarded_start :
  cover property (@(posedge clk) disable iff (!rst_n) state == STATE_LATE_LINE);

  c_cut_by_close :
  cover property (@(posedge clk) disable iff (!rst_n) write_data && !last ##1 !fifo_open);

endmodule

bind isl_rx_port isl_rx_port_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .fifo_open (fifo_open),
    .m_valid   (m_valid),
    .m_entry   (m_entry),
    .item_valid(item_valid),
    .item_type (item_type),
    .hold_valid(hold_valid_reg),
    .hold_type (hold_type_reg),
    .state     (u_delineate.state_reg),
    .count     (u_delineate.count_reg),
    .max_len   (packet_max_len_reg),
    .wait_valid(u_delineate.wait_valid_reg),
    .waited    (u_delineate.waited_reg),
    .cfg_valid (cfg_valid),
    .check_item (check_is_item),
    .key_reached(key_reached),
    .restart    (restart_reg),
    .adopt      (adopt)
);
