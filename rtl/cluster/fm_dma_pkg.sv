// DMA descriptors, burst slots and their sizes
package fm_dma_pkg;
  import fm_pkg::*;

  localparam int DMA_QUEUE_W = $clog2(DMA_QUEUE_DEPTH);
  localparam int DMA_SLOTS = 16;
  localparam int DMA_SLOT_W = $clog2(DMA_SLOTS);
  localparam int DMA_ROWS = 256;
  localparam int DMA_ROW_W = $clog2(DMA_ROWS);

  // A burst of 16 beats can touch 17 staging rows
  localparam int DMA_BURST_ROWS_W = 5;

  typedef struct packed {
    logic [31:0] src;
    logic [31:0] dst;
    logic [15:0] length;
    logic [31:0] src_stride1;
    logic [31:0] dst_stride1;
    logic [15:0] count1;
    logic [31:0] src_stride2;
    logic [31:0] dst_stride2;
    logic [15:0] count2;
    logic        invalid;
  } dma_desc_t;

  // One burst in flight. Its rows sit in the staging buffer from base on,
  // with the first word at lane align of the first row.
  typedef struct packed {
    logic [31:0]                 src;
    logic [31:0]                 dst;
    logic [6:0]                  words;
    logic [1:0]                  align;
    logic                        src_local;
    logic                        dst_local;
    logic [DMA_BURST_ROWS_W-1:0] rows;
    logic [DMA_BURST_ROWS_W-1:0] beats;
    logic [DMA_ROW_W-1:0]        base;
    logic [DMA_QUEUE_W-1:0]      entry;
  } dma_slot_t;

endpackage
