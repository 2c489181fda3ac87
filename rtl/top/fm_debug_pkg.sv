// Debug module register layout (RISC-V external debug, version 0.13)
package fm_debug_pkg;

  // The APB block uses only the address width, so most constants look unused to it
  /* verilator lint_off UNUSEDPARAM */

  localparam int DMI_ADDR_W = 7;

  // DMI register addresses
  localparam logic [DMI_ADDR_W-1:0] DMI_DATA0 = 7'h04;
  localparam logic [DMI_ADDR_W-1:0] DMI_DMCONTROL = 7'h10;
  localparam logic [DMI_ADDR_W-1:0] DMI_DMSTATUS = 7'h11;
  localparam logic [DMI_ADDR_W-1:0] DMI_ABSTRACTCS = 7'h16;
  localparam logic [DMI_ADDR_W-1:0] DMI_COMMAND = 7'h17;
  localparam logic [DMI_ADDR_W-1:0] DMI_ABSTRACTAUTO = 7'h18;
  localparam logic [DMI_ADDR_W-1:0] DMI_SBCS = 7'h38;
  localparam logic [DMI_ADDR_W-1:0] DMI_SBADDRESS0 = 7'h39;
  localparam logic [DMI_ADDR_W-1:0] DMI_SBDATA0 = 7'h3C;
  localparam logic [DMI_ADDR_W-1:0] DMI_HALTSUM0 = 7'h40;

  localparam logic [3:0] DM_VERSION_0_13 = 4'd2;
  localparam logic [2:0] SB_VERSION_1 = 3'd1;
  localparam logic [2:0] SB_ACCESS_32 = 3'd2;
  localparam logic [6:0] SB_ADDRESS_BITS = 7'd32;
  localparam logic [7:0] CMDTYPE_ACCESS_REGISTER = 8'd0;
  localparam logic [2:0] AARSIZE_32 = 3'd2;
  /* verilator lint_on UNUSEDPARAM */

  typedef enum logic [2:0] {
    CMDERR_NONE          = 3'd0,
    CMDERR_BUSY          = 3'd1,
    CMDERR_NOT_SUPPORTED = 3'd2,
    CMDERR_EXCEPTION     = 3'd3,
    CMDERR_HALT_RESUME   = 3'd4,
    CMDERR_BUS           = 3'd5,
    CMDERR_OTHER         = 3'd7
  } cmderr_e;

  typedef enum logic [2:0] {
    SBERROR_NONE      = 3'd0,
    SBERROR_TIMEOUT   = 3'd1,
    SBERROR_ADDRESS   = 3'd2,
    SBERROR_ALIGNMENT = 3'd3,
    SBERROR_SIZE      = 3'd4,
    SBERROR_OTHER     = 3'd7
  } sberror_e;

  typedef struct packed {
    logic       haltreq;
    logic       resumereq;
    logic       hartreset;
    logic       ackhavereset;
    logic       reserved0;
    logic       hasel;
    logic [9:0] hartsello;
    logic [9:0] hartselhi;
    logic [1:0] reserved1;
    logic       setresethaltreq;
    logic       clrresethaltreq;
    logic       ndmreset;
    logic       dmactive;
  } dmcontrol_t;

  typedef struct packed {
    logic [8:0] reserved0;
    logic       impebreak;
    logic [1:0] reserved1;
    logic       allhavereset;
    logic       anyhavereset;
    logic       allresumeack;
    logic       anyresumeack;
    logic       allnonexistent;
    logic       anynonexistent;
    logic       allunavail;
    logic       anyunavail;
    logic       allrunning;
    logic       anyrunning;
    logic       allhalted;
    logic       anyhalted;
    logic       authenticated;
    logic       authbusy;
    logic       hasresethaltreq;
    logic       confstrptrvalid;
    logic [3:0] version;
  } dmstatus_t;

  typedef struct packed {
    logic [2:0]  reserved0;
    logic [4:0]  progbufsize;
    logic [10:0] reserved1;
    logic        busy;
    logic        reserved2;
    cmderr_e     cmderr;
    logic [3:0]  reserved3;
    logic [3:0]  datacount;
  } abstractcs_t;

  typedef struct packed {
    logic [7:0]  cmdtype;
    logic        reserved0;
    logic [2:0]  aarsize;
    logic        aarpostincrement;
    logic        postexec;
    logic        transfer;
    logic        write;
    logic [15:0] regno;
  } command_t;

  typedef struct packed {
    logic [2:0] sbversion;
    logic [5:0] reserved0;
    logic       sbbusyerror;
    logic       sbbusy;
    logic       sbreadonaddr;
    logic [2:0] sbaccess;
    logic       sbautoincrement;
    logic       sbreadondata;
    sberror_e   sberror;
    logic [6:0] sbasize;
    logic       sbaccess128;
    logic       sbaccess64;
    logic       sbaccess32;
    logic       sbaccess16;
    logic       sbaccess8;
  } sbcs_t;

endpackage
