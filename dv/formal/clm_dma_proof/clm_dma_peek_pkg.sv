// Inside state of the readout, as the one-channel proof reads it
package clm_dma_peek_pkg;
  import clm_pkg::*;

  localparam int unsigned STREAMS = 2;
  localparam int unsigned CH_BEATS = DMA_CH_BYTES / (AXI_DATA_W / 8);
  localparam int unsigned OFF_W = $clog2(CH_BEATS + 1);
  localparam int unsigned LEN_W = $clog2(DMA_BURST_MAX + 1);
  localparam int unsigned RING_BEATS = 2 * DMA_BURST_MAX;
  localparam int unsigned RING_W = $clog2(RING_BEATS);
  localparam int unsigned ROOM_W = $clog2(2 * RING_BEATS + 1);
  localparam int unsigned BUF_ADDR_W = RING_W + 1;
  localparam int unsigned DESC_DEPTH = 4;
  localparam int unsigned DESC_PTR_W = 2;
  localparam int unsigned ISSUE_W = $clog2(DMA_OUTSTANDING + 1);
  localparam int unsigned ISSUE_PTR_W = $clog2(DMA_OUTSTANDING);
  localparam int unsigned WQ_PTR_W = 2;
  localparam int unsigned WQ_SLOTS = 1 << WQ_PTR_W;

  typedef struct packed {
    // capture control and channel allocation
    logic [1:0]            state;
    dma_cfg_t              cfg;
    logic [NUM_CH-1:0]     pending;
    logic [CH_W-1:0]       next_ch;
    logic [ROW_W-1:0]      next_row;
    logic                  flash;
    logic                  next_valid;
    logic [AXI_ADDR_W-1:0] next_offset;
    logic [AXI_ADDR_W-1:0] next_region;
    logic [OFF_W-1:0]      next_split;
    logic [2:0]            settle;
    logic [NUM_CH-1:0]     read;
    logic [STREAMS-1:0]    take;

    // read streams and the bank pipeline
    logic [STREAMS-1:0]                 active;
    logic [STREAMS-1:0]                 req;
    logic [STREAMS-1:0][CH_W-1:0]       ch;
    logic [STREAMS-1:0][ROW_W-1:0]      row;
    logic [STREAMS-1:0][CH_ADDR_W-1:0]  word;
    logic [STREAMS-1:0][ROOM_W-1:0]     credit;
    logic [STREAMS-1:0][AXI_ADDR_W-1:0] region;
    logic [STREAMS-1:0][OFF_W-1:0]      split;
    logic [STREAMS-1:0]                 p1;
    logic [STREAMS-1:0]                 p2;
    logic [STREAMS-1:0][CH_ADDR_W-1:0]  word_p1;
    logic [STREAMS-1:0][CH_ADDR_W-1:0]  word_p2;

    // beat assembly and burst cutting
    logic [STREAMS-1:0][WORD_W-1:0]     low;
    logic [STREAMS-1:0]                 beat_valid;
    logic [STREAMS-1:0]                 beat_wait;
    logic [STREAMS-1:0][AXI_DATA_W-1:0] beat_data;
    logic [STREAMS-1:0]                 beat_last;
    logic [STREAMS-1:0][AXI_ADDR_W-1:0] beat_region;
    logic [STREAMS-1:0][OFF_W-1:0]      beat_start;
    logic [STREAMS-1:0][LEN_W-1:0]      beat_len;
    logic [STREAMS-1:0][AXI_ADDR_W-1:0] cut_region;
    logic [STREAMS-1:0][OFF_W-1:0]      cut_start;
    logic [STREAMS-1:0][OFF_W-1:0]      cut_end;
    logic [STREAMS-1:0][OFF_W-1:0]      cut_split;
    logic [STREAMS-1:0]                 write;
    logic [STREAMS-1:0][RING_W-1:0]     wr_ptr;
    logic [STREAMS-1:0][RING_W-1:0]     ring_start;

    // complete bursts waiting for AW
    logic [STREAMS-1:0][DESC_DEPTH-1:0][AXI_ADDR_W-1:0] desc_region;
    logic [STREAMS-1:0][DESC_DEPTH-1:0][OFF_W-1:0]      desc_start;
    logic [STREAMS-1:0][DESC_DEPTH-1:0][LEN_W-1:0]      desc_len;
    logic [STREAMS-1:0][DESC_DEPTH-1:0][RING_W-1:0]     desc_ring;
    logic [STREAMS-1:0][DESC_PTR_W-1:0]                 desc_head;
    logic [STREAMS-1:0][DESC_PTR_W-1:0]                 desc_tail;
    logic [STREAMS-1:0][DESC_PTR_W:0]                   desc_cnt;
    logic [STREAMS-1:0]                                 desc_push;
    logic                                               all_cut;

    // address channel and accepted bursts
    logic [AXI_ADDR_W-1:0]                      awaddr;
    logic [7:0]                                 awlen;
    logic                                       aw_stream;
    logic [RING_W-1:0]                          aw_ring;
    logic [LEN_W-1:0]                           aw_len;
    logic                                       aw_last_pick;
    logic [ISSUE_W-1:0]                         issued;
    logic                                       aw_load;
    logic                                       pick;
    logic [DMA_OUTSTANDING-1:0][AXI_ADDR_W-1:0] acc_addr;
    logic [DMA_OUTSTANDING-1:0]                 acc_stream;
    logic [DMA_OUTSTANDING-1:0][RING_W-1:0]     acc_ring;
    logic [DMA_OUTSTANDING-1:0][LEN_W-1:0]      acc_len;
    logic [ISSUE_PTR_W-1:0]                     acc_tail;
    logic [ISSUE_PTR_W-1:0]                     acc_w_head;
    logic [ISSUE_PTR_W-1:0]                     acc_b_head;
    logic [ISSUE_W-1:0]                         acc_w_cnt;
    logic                                       w_pop;

    // data channel
    logic                                wcur_valid;
    logic                                wcur_stream;
    logic [RING_W-1:0]                   wcur_ptr;
    logic [LEN_W-1:0]                    wcur_left;
    logic [WQ_PTR_W-1:0]                 wq_cnt;
    logic                                inflight;
    logic                                inflight_last;
    logic                                buf_re;
    logic [AXI_DATA_W-1:0]               buf_rdata;
    logic [WQ_SLOTS-1:0][AXI_DATA_W-1:0] wq_data;
    logic [WQ_SLOTS-1:0]                 wq_last;
    logic [WQ_PTR_W-1:0]                 wq_head;
    logic [WQ_PTR_W-1:0]                 wq_tail;
    logic                                wvalid;

    // faults and status
    logic        stop;
    logic        fault;
    logic        ovr_pend;
    dma_err_e    fault_err;
    dma_status_t status;

    // tracked slot of the beat buffer
    logic [BUF_ADDR_W-1:0] ram_track_addr;
    logic [AXI_DATA_W-1:0] ram_track_data;
  } dma_peek_t;

endpackage
