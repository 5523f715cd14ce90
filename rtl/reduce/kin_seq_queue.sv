// =============================================================================
// kin_seq_queue.sv : RAM queue with a bypass and a two-beat head
// =============================================================================

module kin_seq_queue #(
    parameter int WIDTH   = 8,
    parameter int DEPTH   = 20,
    parameter int COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  // The RAM reads one cycle after its address, so the head is a two-entry flop
  // stage that is refilled from the RAM ahead of the reader. An input goes to
  // the head directly while the RAM is empty and the head has room, and it
  // skips the queue altogether when the queue is empty and the reader is ready.
  localparam int PTR_W = $clog2(DEPTH);
  localparam int RAM_DEPTH = 1 << PTR_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [        1:0]            head_valid_r;
  logic [        1:0][WIDTH-1:0] head_r;
  logic [COUNT_W-1:0]            ram_count_r;
  logic [  PTR_W-1:0]            read_ptr_r;
  logic [  PTR_W-1:0]            write_ptr_r;
  logic                          read_pending_r;
  logic [  WIDTH-1:0]            ram_rdata;
  logic [COUNT_W-1:0]            count;
  logic                          empty;
  logic                          through;
  logic                          store;
  logic                          pop_head;
  logic [        1:0]            head_left;
  logic [        1:0]            head_used;
  logic                          direct;
  logic                          ram_write;
  logic                          ram_read;

  // ---------------------------------------------------------------------------
  // Occupancy and handshake
  // ---------------------------------------------------------------------------
  assign count    = ram_count_r + COUNT_W'(read_pending_r) + COUNT_W'(head_valid_r[0]) +
      COUNT_W'(head_valid_r[1]);
  assign empty = (count == '0);
  assign through = empty && i_ready;
  assign store = i_valid && !through && (count != FULL);
  assign pop_head = head_valid_r[0] && i_ready;

  assign o_ready = (count != FULL);
  assign o_valid = head_valid_r[0] || (empty && i_valid);
  assign o_data = head_valid_r[0] ? head_r[0] : i_data;
  assign o_count = count;

  // Head entries left after this cycle's pop, and the places they leave
  assign head_left = pop_head ? {1'b0, head_valid_r[1]} : head_valid_r;
  assign head_used = 2'(head_left[0]) + 2'(head_left[1]) + 2'(read_pending_r);

  assign direct = store && (ram_count_r == '0) && (head_used <= 2'd1);
  assign ram_write = store && !direct;
  assign ram_read = (ram_count_r != '0) && (head_used <= 2'd1);

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // The RAM is a power of two deep, so the pointers wrap on their own and are in
  // range even before reset. A 20-beat queue fills the same macros either way.
  kin_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_data),
      .i_wmask('1)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ram_count_r    <= '0;
      read_ptr_r     <= '0;
      write_ptr_r    <= '0;
      read_pending_r <= 1'b0;
    end else begin
      ram_count_r    <= ram_count_r + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      read_pending_r <= ram_read;
      if (ram_read) begin
        read_ptr_r <= read_ptr_r + PTR_W'(1);
      end
      if (ram_write) begin
        write_ptr_r <= write_ptr_r + PTR_W'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Head stage
  // ---------------------------------------------------------------------------
  // The RAM's read data joins behind the entries left, and a direct input joins
  // behind both, so a beat stored while a read is in flight keeps its order.
  logic [WIDTH-1:0] join_data;

  assign join_data = read_pending_r ? ram_rdata : i_data;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= '0;
    end else begin
      head_valid_r[0] <= (head_used != '0) || direct;
      head_valid_r[1] <= (head_used + 2'(direct) >= 2'd2);
    end
  end

  always_ff @(posedge i_clk) begin
    if (head_left[0]) begin
      head_r[0] <= pop_head ? head_r[1] : head_r[0];
    end else begin
      head_r[0] <= join_data;
    end
    if (head_left[1]) begin
      head_r[1] <= head_r[1];
    end else if (head_left[0]) begin
      head_r[1] <= join_data;
    end else begin
      head_r[1] <= i_data;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
`ifndef SYNTHESIS
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> o_ready || through);

  // The head is refilled ahead of the reader, so a held beat is always offered
  a_head_offered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !empty |-> head_valid_r[0]);

  a_head_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid_r[1] |-> head_valid_r[0]);

  a_join_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_used + 2'(direct) <= 2'd2);

  a_ram_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_write |-> ram_count_r != FULL);
`endif

endmodule
