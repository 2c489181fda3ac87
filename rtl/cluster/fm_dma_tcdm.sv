// DMA access to the local shared memory through four word ports
//
// The reader gathers the words of one staging row at a time, one word per
// port, and hands finished rows to the staging buffer. The writer scatters
// staging rows to the destination the same way. Both move row by row in lock
// step across the ports and share each port cycle by cycle. Responses come a
// fixed two cycles after the grant, so a row is complete two cycles after its
// last grant and a burst is written two cycles after the grant of its last row.
// Each port keeps its own word address register, so no adder sits between a
// register and the request.
module fm_dma_tcdm
  import fm_pkg::*;
#(
    localparam int PORTS  = 4,
    localparam int SLOT_W = 4,
    localparam int ROW_W  = 8,
    localparam int ROWS_W = 5
) (
    input logic i_clk,
    input logic i_rst_n,

    // Read jobs: the first source word, the number of rows, and the first and
    // last active lanes. A job is taken in the cycle the previous one issues
    // its last row.
    input  logic              i_read_job_valid,
    output logic              o_read_job_pop,
    input  logic [SLOT_W-1:0] i_read_slot,
    input  logic [      29:0] i_read_word,
    input  logic [ROWS_W-1:0] i_read_rows,
    input  logic [       1:0] i_read_first,
    input  logic [       1:0] i_read_last,
    input  logic [ ROW_W-1:0] i_read_base,

    // Rows read, towards the staging buffer
    output logic              o_row_valid,
    input  logic              i_row_ready,
    output logic [ ROW_W-1:0] o_row_addr,
    output logic [FLIT_W-1:0] o_row_data,
    output logic [SLOT_W-1:0] o_row_slot,
    output logic              o_row_last,
    output logic              o_row_err,

    // Write jobs and their rows from the staging buffer. Rows of a slot whose
    // read failed are taken and dropped without a write.
    input  logic                   i_write_job_valid,
    output logic                   o_write_job_ready,
    input  logic [     SLOT_W-1:0] i_write_slot,
    input  logic [           29:0] i_write_word,
    input  logic [     ROWS_W-1:0] i_write_rows,
    input  logic [            1:0] i_write_first,
    input  logic [            1:0] i_write_last,
    input  logic [(1<<SLOT_W)-1:0] i_drop,
    input  logic                   i_write_row_valid,
    input  logic [     FLIT_W-1:0] i_write_row_data,
    output logic                   o_write_row_pop,

    output logic              o_write_done,
    output logic [SLOT_W-1:0] o_write_done_slot,
    output logic              o_write_done_err,

    // Shared-memory ports
    output logic      [PORTS-1:0] o_tcdm_req_valid,
    output tcdm_req_t [PORTS-1:0] o_tcdm_req,
    input  logic      [PORTS-1:0] i_tcdm_req_ready,
    input  logic      [PORTS-1:0] i_tcdm_rsp_valid,
    input  tcdm_rsp_t [PORTS-1:0] i_tcdm_rsp
);

  localparam int ROW_FIFO_DEPTH = 4;
  localparam int LATENCY = 2;

  typedef struct packed {
    logic [ROW_W-1:0]  addr;
    logic [SLOT_W-1:0] slot;
    logic              last;
  } row_tag_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [29:0]       word;
    logic [ROWS_W-1:0] rows;
    logic [1:0]        first;
    logic [1:0]        last;
  } job_t;

  typedef struct packed {
    logic [ROW_W-1:0]  addr;
    logic [FLIT_W-1:0] data;
    logic [SLOT_W-1:0] slot;
    logic              last;
    logic              err;
  } row_t;

  function automatic logic [PORTS-1:0] active_lanes(logic [ROWS_W-1:0] row, logic [ROWS_W-1:0] rows,
                                                    logic [1:0] first, logic [1:0] last);
    logic [PORTS-1:0] lanes;
    lanes = '1;
    if (row == '0) lanes = lanes & (4'b1111 << first);
    if (row == rows - 1'b1) lanes = lanes & (4'b1111 >> (2'd3 - last));
    return lanes;
  endfunction

  // Word of each port in the first row. The first word sits at lane first,
  // so port p starts p - first words after it.
  function automatic logic [PORTS-1:0][29:0] port_words(logic [29:0] word, logic [1:0] first);
    logic [PORTS-1:0][29:0] words;
    for (int port = 0; port < PORTS; port++) begin
      words[port] = word + 30'(signed'(3'(port) - {1'b0, first}));
    end
    return words;
  endfunction

  function automatic logic [PORTS-1:0][29:0] next_row(logic [PORTS-1:0][29:0] words);
    logic [PORTS-1:0][29:0] next;
    for (int port = 0; port < PORTS; port++) next[port] = words[port] + 30'd4;
    return next;
  endfunction

  // Reader state
  logic rd_active_r;
  logic [SLOT_W-1:0] rd_slot_r;
  logic [PORTS-1:0][29:0] rd_word_r;
  logic [ROWS_W-1:0] rd_row_r;
  logic [ROWS_W-1:0] rd_rows_r;
  logic [1:0] rd_first_r;
  logic [1:0] rd_last_r;
  logic [ROW_W-1:0] rd_base_r;
  logic [PORTS-1:0] rd_done_r;
  logic [PORTS-1:0] rd_lanes;
  logic [PORTS-1:0] rd_request;
  logic [PORTS-1:0] rd_grant;
  logic rd_row_issued;
  logic rd_credit;

  // Writer state
  logic wr_active_r;
  logic [SLOT_W-1:0] wr_slot_r;
  logic [PORTS-1:0][29:0] wr_word_r;
  logic [ROWS_W-1:0] wr_row_r;
  logic [ROWS_W-1:0] wr_rows_r;
  logic [1:0] wr_first_r;
  logic [1:0] wr_last_r;
  logic [PORTS-1:0] wr_done_r;
  logic [PORTS-1:0] wr_lanes;
  logic [PORTS-1:0] wr_request;
  logic [PORTS-1:0] wr_grant;
  logic wr_row_issued;

  // Response tracking
  logic [LATENCY-1:0][PORTS-1:0] port_valid_r;
  logic [LATENCY-1:0][PORTS-1:0] port_read_r;
  logic [LATENCY-1:0] row_valid_r;
  row_tag_t [LATENCY-1:0] row_tag_r;
  logic [LATENCY-1:0] done_valid_r;
  logic [LATENCY-1:0][SLOT_W-1:0] done_slot_r;
  logic [PORTS-1:0][31:0] hold_r;
  logic rd_err_r;
  logic wr_err_r;

  // Row FIFO towards the staging buffer
  logic row_fifo_ready;
  logic [$clog2(ROW_FIFO_DEPTH+1)-1:0] row_fifo_count;
  row_t row_in;
  row_t row_out;

  // Credit: every row in the response pipe must find room in the FIFO
  assign rd_credit = 32'(row_fifo_count) + 32'(row_valid_r[0]) + 32'(row_valid_r[1]) <
      ROW_FIFO_DEPTH;

  assign rd_lanes = active_lanes(rd_row_r, rd_rows_r, rd_first_r, rd_last_r);
  assign rd_request = (rd_active_r && rd_credit) ? (rd_lanes & ~rd_done_r) : '0;
  assign rd_row_issued = rd_active_r && (rd_grant != '0) &&
      ((rd_done_r | rd_grant | ~rd_lanes) == '1);

  // Write jobs wait in a short queue so that bursts follow each other without a gap
  logic job_valid;
  logic [1:0] job_count;
  job_t job_in;
  job_t job;
  logic job_pop;
  logic wr_drop;
  logic rd_last_row;
  logic wr_last_row;
  logic rd_load;
  logic wr_load;

  assign job_in = '{
          slot: i_write_slot,
          word: i_write_word,
          rows: i_write_rows,
          first: i_write_first,
          last: i_write_last
      };

  fm_fifo #(
      .T    (job_t),
      .DEPTH(2)
  ) u_job_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_write_job_valid),
      .o_ready(o_write_job_ready),
      .i_data (job_in),
      .o_valid(job_valid),
      .i_ready(job_pop),
      .o_data (job),
      .o_count(job_count)
  );

  assign wr_drop = i_drop[wr_slot_r];
  assign wr_lanes = active_lanes(wr_row_r, wr_rows_r, wr_first_r, wr_last_r);
  assign wr_request = (wr_active_r && i_write_row_valid && !wr_drop) ? (wr_lanes & ~wr_done_r) : '0;
  assign wr_row_issued = wr_active_r && i_write_row_valid &&
      (wr_drop || ((wr_grant != '0) && ((wr_done_r | wr_grant | ~wr_lanes) == '1)));
  assign o_write_row_pop = wr_row_issued;

  assign rd_last_row = rd_row_r == rd_rows_r - 1'b1;
  assign wr_last_row = wr_row_r == wr_rows_r - 1'b1;
  assign rd_load = i_read_job_valid && (!rd_active_r || (rd_row_issued && rd_last_row));
  assign wr_load = job_valid && (!wr_active_r || (wr_row_issued && wr_last_row));
  assign o_read_job_pop = rd_load;
  assign job_pop = wr_load;

  // Port sharing: a request that was not taken keeps its owner, otherwise
  // reader and writer alternate
  logic [PORTS-1:0] hold_owner_r;
  logic [PORTS-1:0] owner_read_r;
  logic [PORTS-1:0] prefer_read_r;
  logic [PORTS-1:0] owner_read;

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      if (hold_owner_r[port] && (owner_read_r[port] ? rd_request[port] : wr_request[port])) begin
        owner_read[port] = owner_read_r[port];
      end else if (rd_request[port] && wr_request[port]) begin
        owner_read[port] = prefer_read_r[port];
      end else begin
        owner_read[port] = rd_request[port];
      end

      o_tcdm_req_valid[port] = owner_read[port] ? rd_request[port] : wr_request[port];
      o_tcdm_req[port].we = !owner_read[port];
      o_tcdm_req[port].addr = {owner_read[port] ? rd_word_r[port] : wr_word_r[port], 2'b00};
      o_tcdm_req[port].be = 4'hF;
      o_tcdm_req[port].wdata = i_write_row_data[32*port+:32];
      o_tcdm_req[port].amo = AMO_NONE;
      o_tcdm_req[port].hart = '0;

      rd_grant[port] = o_tcdm_req_valid[port] && i_tcdm_req_ready[port] && owner_read[port];
      wr_grant[port] = o_tcdm_req_valid[port] && i_tcdm_req_ready[port] && !owner_read[port];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_owner_r  <= '0;
      owner_read_r  <= '0;
      prefer_read_r <= '0;
    end else begin
      hold_owner_r  <= o_tcdm_req_valid & ~i_tcdm_req_ready;
      owner_read_r  <= owner_read;
      prefer_read_r <= prefer_read_r ^ (rd_request & wr_request);
    end
  end

  // Reader and writer progress
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_active_r <= 1'b0;
      rd_done_r   <= '0;
      wr_active_r <= 1'b0;
      wr_done_r   <= '0;
    end else begin
      if (rd_load) begin
        rd_active_r <= 1'b1;
        rd_done_r   <= '0;
      end else if (rd_row_issued) begin
        rd_done_r <= '0;
        if (rd_last_row) rd_active_r <= 1'b0;
      end else begin
        rd_done_r <= rd_done_r | rd_grant;
      end

      if (wr_load) begin
        wr_active_r <= 1'b1;
        wr_done_r   <= '0;
      end else if (wr_row_issued) begin
        wr_done_r <= '0;
        if (wr_last_row) wr_active_r <= 1'b0;
      end else begin
        wr_done_r <= wr_done_r | wr_grant;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_load) begin
      rd_slot_r  <= i_read_slot;
      rd_word_r  <= port_words(i_read_word, i_read_first);
      rd_row_r   <= '0;
      rd_rows_r  <= i_read_rows;
      rd_first_r <= i_read_first;
      rd_last_r  <= i_read_last;
      rd_base_r  <= i_read_base;
    end else if (rd_row_issued) begin
      rd_word_r <= next_row(rd_word_r);
      rd_row_r  <= rd_row_r + 1'b1;
    end
    if (wr_load) begin
      wr_slot_r  <= job.slot;
      wr_word_r  <= port_words(job.word, job.first);
      wr_row_r   <= '0;
      wr_rows_r  <= job.rows;
      wr_first_r <= job.first;
      wr_last_r  <= job.last;
    end else if (wr_row_issued) begin
      wr_word_r <= next_row(wr_word_r);
      wr_row_r  <= wr_row_r + 1'b1;
    end
  end

  // Response pipes
  logic [PORTS-1:0] rsp_read;
  logic [PORTS-1:0] rsp_write;
  logic rsp_read_err;
  logic rsp_write_err;

  always_comb begin
    rsp_read_err  = 1'b0;
    rsp_write_err = 1'b0;
    for (int port = 0; port < PORTS; port++) begin
      rsp_read[port]  = port_valid_r[LATENCY-1][port] && port_read_r[LATENCY-1][port];
      rsp_write[port] = port_valid_r[LATENCY-1][port] && !port_read_r[LATENCY-1][port];
      if (rsp_read[port] && i_tcdm_rsp[port].err) rsp_read_err = 1'b1;
      if (rsp_write[port] && i_tcdm_rsp[port].err) rsp_write_err = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      port_valid_r <= '0;
      row_valid_r <= '0;
      done_valid_r <= '0;
      rd_err_r <= 1'b0;
      wr_err_r <= 1'b0;
    end else begin
      port_valid_r <= {port_valid_r[LATENCY-2:0], rd_grant | wr_grant};
      row_valid_r <= {row_valid_r[LATENCY-2:0], rd_row_issued};
      done_valid_r <= {done_valid_r[LATENCY-2:0], wr_row_issued && wr_last_row};
      rd_err_r <= row_valid_r[LATENCY-1] ? 1'b0 : (rd_err_r || rsp_read_err);
      wr_err_r <= done_valid_r[LATENCY-1] ? 1'b0 : (wr_err_r || rsp_write_err);
    end
  end

  always_ff @(posedge i_clk) begin
    port_read_r <= {port_read_r[LATENCY-2:0], rd_grant};
    row_tag_r <= {
      row_tag_r[LATENCY-2:0],
      row_tag_t'{addr: rd_base_r + ROW_W'(rd_row_r), slot: rd_slot_r, last: rd_last_row}
    };
    done_slot_r <= {done_slot_r[LATENCY-2:0], wr_slot_r};
    for (int port = 0; port < PORTS; port++) begin
      if (rsp_read[port]) hold_r[port] <= i_tcdm_rsp[port].rdata;
    end
  end

  // Finished rows: words of this cycle's responses, the rest from the holds
  always_comb begin
    row_in.addr = row_tag_r[LATENCY-1].addr;
    row_in.slot = row_tag_r[LATENCY-1].slot;
    row_in.last = row_tag_r[LATENCY-1].last;
    row_in.err  = rd_err_r || rsp_read_err;
    for (int port = 0; port < PORTS; port++) begin
      row_in.data[32*port+:32] = rsp_read[port] ? i_tcdm_rsp[port].rdata : hold_r[port];
    end
  end

  fm_fifo #(
      .T    (row_t),
      .DEPTH(ROW_FIFO_DEPTH)
  ) u_row_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(row_valid_r[LATENCY-1]),
      .o_ready(row_fifo_ready),
      .i_data (row_in),
      .o_valid(o_row_valid),
      .i_ready(i_row_ready),
      .o_data (row_out),
      .o_count(row_fifo_count)
  );

  assign o_row_addr = row_out.addr;
  assign o_row_data = row_out.data;
  assign o_row_slot = row_out.slot;
  assign o_row_last = row_out.last;
  assign o_row_err = row_out.err;

  assign o_write_done = done_valid_r[LATENCY-1];
  assign o_write_done_slot = done_slot_r[LATENCY-1];
  assign o_write_done_err = wr_err_r || rsp_write_err;

  logic unused_count;
  assign unused_count = ^job_count;

`ifndef SYNTHESIS
  for (genvar port = 0; port < PORTS; port++) begin : g_assert_port
    property p_fixed_latency;
      @(posedge i_clk) disable iff (!i_rst_n) i_tcdm_rsp_valid[port] == port_valid_r[LATENCY-1][port];
    endproperty
    assert property (p_fixed_latency);
  end

  property p_row_fifo_room;
    @(posedge i_clk) disable iff (!i_rst_n) row_valid_r[LATENCY-1] |-> row_fifo_ready;
  endproperty
  assert property (p_row_fifo_room);

  property p_rows_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n)
        (rd_load |-> i_read_rows != '0) and (wr_load |-> job.rows != '0);
  endproperty
  assert property (p_rows_nonzero);

`endif

endmodule
