// System bus access of the debug module
//
// sbcs, sbaddress0 and sbdata0 start single 32-bit reads and writes on the
// memory tile's system bus port, one at a time. The request and the wait for
// its response run on the block reset only, so a debugger that clears
// dmactive in mid-access still sees sbbusy until the response is back, and
// that response is dropped.
module fm_debug_sba
  import fm_debug_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_active,

    // Register accesses, decoded by the debug module
    input  logic         i_sbcs_write,
    input  logic         i_address_write,
    input  logic         i_data_write,
    input  logic         i_data_read,
    input  logic  [31:0] i_wdata,
    output sbcs_t        o_sbcs,
    output logic  [31:0] o_address,
    output logic  [31:0] o_data,

    // Memory tile port
    output logic        o_sba_valid,
    output logic        o_sba_we,
    output logic [31:0] o_sba_addr,
    output logic [31:0] o_sba_wdata,
    input  logic        i_sba_ready,
    input  logic        i_sba_rsp_valid,
    input  logic [31:0] i_sba_rsp_rdata,
    input  logic        i_sba_rsp_err
);

  logic readonaddr_r;
  logic [2:0] access_r;
  logic autoincrement_r;
  logic readondata_r;
  sberror_e error_r;
  logic busyerror_r;
  logic [31:0] address_r;
  logic [31:0] data_r;

  logic request_r;
  logic write_r;
  logic [31:0] request_address_r;
  logic [31:0] request_data_r;
  logic waiting_r;
  logic discard_r;

  // Read-only fields of a written sbcs are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  sbcs_t write_fields;
  /* verilator lint_on UNUSEDSIGNAL */
  logic busy;
  logic errors_clear;
  logic start_read;
  logic start_write;
  logic start;
  logic [31:0] start_address;
  logic size_bad;
  logic alignment_bad;
  logic response;
  logic keep_response;

  assign write_fields = sbcs_t'(i_wdata);
  assign busy = request_r || waiting_r;
  assign errors_clear = (error_r == SBERROR_NONE) && !busyerror_r;

  // Access start
  assign start_read = i_active && !busy && errors_clear &&
      ((i_address_write && readonaddr_r) || (i_data_read && readondata_r));
  assign start_write = i_active && !busy && errors_clear && i_data_write;
  assign start = start_read || start_write;
  assign start_address = i_address_write ? i_wdata : address_r;
  assign size_bad = (access_r != SB_ACCESS_32);
  assign alignment_bad = (start_address[1:0] != 2'b00);

  assign response = waiting_r && i_sba_rsp_valid;
  assign keep_response = response && !discard_r && i_active;

  // Bus request and response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_r <= 1'b0;
      waiting_r <= 1'b0;
      discard_r <= 1'b0;
      write_r   <= 1'b0;
    end else begin
      if (start && !size_bad && !alignment_bad) begin
        request_r <= 1'b1;
        write_r   <= start_write;
      end else if (request_r && i_sba_ready) begin
        request_r <= 1'b0;
      end

      if (request_r && i_sba_ready) waiting_r <= 1'b1;
      else if (response) waiting_r <= 1'b0;

      if (response) discard_r <= 1'b0;
      else if (busy && !i_active) discard_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      request_address_r <= start_address;
      request_data_r <= i_wdata;
    end
  end

  // Registers, cleared while dmactive is low
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_active) begin
      readonaddr_r <= 1'b0;
      access_r <= SB_ACCESS_32;
      autoincrement_r <= 1'b0;
      readondata_r <= 1'b0;
      error_r <= SBERROR_NONE;
      busyerror_r <= 1'b0;
      address_r <= '0;
      data_r <= '0;
    end else begin
      if (i_sbcs_write) begin
        readonaddr_r <= write_fields.sbreadonaddr;
        access_r <= write_fields.sbaccess;
        autoincrement_r <= write_fields.sbautoincrement;
        readondata_r <= write_fields.sbreadondata;
        if (write_fields.sbbusyerror) busyerror_r <= 1'b0;
        if (write_fields.sberror != SBERROR_NONE)
          error_r <= sberror_e'(error_r & ~write_fields.sberror);
      end

      if ((i_address_write || i_data_write || i_data_read) && busy) busyerror_r <= 1'b1;
      if (i_address_write && !busy) address_r <= i_wdata;
      if (i_data_write && !busy) data_r <= i_wdata;

      if (start && size_bad) error_r <= SBERROR_SIZE;
      else if (start && alignment_bad) error_r <= SBERROR_ALIGNMENT;

      // Only a successful access moves the address on
      if (keep_response) begin
        if (i_sba_rsp_err) begin
          error_r <= SBERROR_ADDRESS;
        end else begin
          if (!write_r) data_r <= i_sba_rsp_rdata;
          if (autoincrement_r) address_r <= address_r + 32'd4;
        end
      end
    end
  end

  always_comb begin
    o_sbcs = '0;
    o_sbcs.sbversion = SB_VERSION_1;
    o_sbcs.sbbusyerror = busyerror_r;
    o_sbcs.sbbusy = busy;
    o_sbcs.sbreadonaddr = readonaddr_r;
    o_sbcs.sbaccess = access_r;
    o_sbcs.sbautoincrement = autoincrement_r;
    o_sbcs.sbreadondata = readondata_r;
    o_sbcs.sberror = error_r;
    o_sbcs.sbasize = SB_ADDRESS_BITS;
    o_sbcs.sbaccess32 = 1'b1;
  end

  assign o_address = address_r;
  assign o_data = data_r;

  assign o_sba_valid = request_r;
  assign o_sba_we = write_r;
  assign o_sba_addr = request_address_r;
  assign o_sba_wdata = request_data_r;

`ifndef SYNTHESIS
  a_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_sba_valid && !i_sba_ready |=> o_sba_valid && $stable(
      o_sba_we
  ) && $stable(
      o_sba_addr
  ) && $stable(
      o_sba_wdata
  ));

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(request_r && waiting_r));

  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sba_rsp_valid |-> waiting_r);

  a_busy_blocks_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !busy);
`endif

endmodule
