package cel_oc_pkg;

  import cel_pkg::*;

  // column and bus word geometry
  localparam int unsigned OC_COL_BYTES = Z / 8;
  localparam int unsigned OC_COL_BYTES_LOG2 = $clog2(OC_COL_BYTES);
  localparam int unsigned OC_COL_BYTES_W = $clog2(OC_COL_BYTES + 1);
  localparam int unsigned OC_QUADS = OC_COL_BYTES / 4;
  localparam int unsigned OC_QUAD_W = $clog2(OC_QUADS);
  localparam int unsigned OC_DATA_COLS = FRAME_DATA_BYTES / OC_COL_BYTES;
  localparam int unsigned OC_POS_W = $clog2(PAYLOAD_MAX_COLS + MB_MAX + 1);
  localparam int unsigned OC_META_W = 7;
  localparam int unsigned OC_META_END_W = 8;

  // write requests of one frame: data in requests of OC_REQ_BEATS beats, then one for metadata
  localparam int unsigned OC_REQ_BEATS = 16;
  localparam int unsigned OC_DATA_REQS = OC_DATA_COLS / OC_REQ_BEATS;
  localparam int unsigned OC_REQ_W = $clog2(OC_DATA_REQS + 1);
  localparam int unsigned OC_META_BEATS_W = 2;
  localparam int unsigned OC_DATA_OFFSET_W = 12;

  // frames in flight, from first word to result
  localparam int unsigned OC_FRAMES = 4;
  localparam int unsigned OC_FRAME_W = $clog2(OC_FRAMES);
  localparam int unsigned OC_PENDING_W = 4;

  // queues of the write side
  localparam int unsigned OC_BEAT_DEPTH = 8;
  localparam int unsigned OC_CREDIT_W = $clog2(OC_BEAT_DEPTH + 1);
  localparam int unsigned OC_FATE_DEPTH = 8;
  localparam int unsigned OC_TAG_DEPTH = 16;

  // soft-data dump: a column of Z 4-bit llrs leaves as eight half beats
  localparam int unsigned OC_HALF_BEATS = 2 * FB_LLR_W;
  localparam int unsigned OC_HALF_W = $clog2(OC_HALF_BEATS + 1);
  localparam int unsigned OC_SOFT_BYTES_W = $clog2(FB_LLR_W * FRAME_MAX_BITS / 8 + 1);

  // syndrome pipeline
  localparam int unsigned OC_COLMEM_LATENCY = 2;
  localparam int unsigned OC_ACCUM_STAGES = 2;

  // frame context, taken with the first word of a frame; the frame index is page.frame
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [7:0]            attempt;
    logic                  converged;
    logic [CODE_W-1:0]     code;
    logic [DIE_W-1:0]      die;
    cel_page_t             page;
    logic [6:0]            meta_len;
    logic [AXI_ADDR_W-1:0] data_addr;
    logic [AXI_ADDR_W-1:0] meta_addr;
  } cel_oc_job_t;

  // soft-data dump of a frame, taken with its first column; zero for a decoded frame
  typedef struct packed {
    logic                  dump;
    logic [AXI_ADDR_W-1:0] soft_addr;
  } cel_oc_dump_job_t;

  // one block column of the decoded codeword
  typedef struct packed {
    logic         last;
    logic         ecc_fail;
    logic [Z-1:0] data;
  } cel_oc_word_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              frame;
    logic [7:0]        attempt;
    logic              success;
    logic              dropped;
    logic              syndrome_fail;
    logic              crc_fail;
    logic              miscorrection;
    logic              ecc_fail;
    logic              bus_error;
    logic              bus_decerr;
  } cel_oc_result_t;

  // where a frame's payload sits, derived from its context and code
  typedef struct packed {
    logic [OC_POS_W-1:0]        last_payload;
    logic [OC_POS_W-1:0]        last_word;
    logic [COL_W-1:0]           kb;
    logic [OC_QUAD_W-1:0]       crc_quad;
    logic [OC_QUAD_W-1:0]       meta_quad;
    logic [OC_META_END_W-1:0]   meta_end;
    logic [OC_META_BEATS_W-1:0] meta_beats;
  } cel_oc_geometry_t;

  // what the payload and syndrome stages need to know about a word
  typedef struct packed {
    logic [OC_FRAME_W-1:0]     frame;
    logic                      first;
    logic                      last;
    logic                      payload;
    logic                      payload_last;
    logic [OC_COL_BYTES_W-1:0] crc_bytes;
    logic [OC_QUAD_W-1:0]      crc_quad;
    logic                      beat;
    logic                      beat_meta;
    logic                      beat_last;
    logic [OC_QUAD_W-1:0]      meta_quad;
    logic [OC_COL_BYTES-1:0]   strb;
    logic                      ecc_fail;
    logic                      bad_last;
  } cel_oc_tag_t;

  // one write beat on its way to the axi client
  typedef struct packed {
    logic [OC_FRAME_W-1:0]   frame;
    logic                    req_last;
    logic [OC_COL_BYTES-1:0] strb;
    logic [Z-1:0]            data;
  } cel_oc_beat_t;

  typedef struct packed {
    logic [OC_QUAD_W-1:0]       quad;
    logic [OC_META_END_W-1:0]   stop;
    logic [OC_META_BEATS_W-1:0] beats;
  } cel_oc_meta_place_t;

  // ring entry fields the write side reads
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]      data_addr;
    logic [AXI_ADDR_W-1:0]      meta_addr;
    logic [6:0]                 meta_len;
    logic                       frame;
    logic                       dump;
    logic [AXI_ADDR_W-1:0]      soft_addr;
    logic [OC_SOFT_BYTES_W-1:0] soft_bytes;
  } cel_oc_wr_ctx_t;

  function automatic logic [OC_META_W-1:0] oc_frame_meta(logic [6:0] meta_len);
    return (FRAMES_PER_SECTOR > 1) ? (meta_len >> 1) : meta_len;
  endfunction

  // byte offset of a frame's metadata from meta_addr
  function automatic logic [OC_META_W-1:0] oc_meta_rel(logic [6:0] meta_len, logic frame);
    return ((FRAMES_PER_SECTOR > 1) && frame) ? oc_frame_meta(meta_len) : '0;
  endfunction

  // byte offset of data request r from data_addr
  function automatic logic [OC_DATA_OFFSET_W-1:0] oc_data_offset(logic frame,
                                                                 logic [OC_REQ_W-1:0] req);
    logic [OC_DATA_OFFSET_W-1:0] offset;
    offset = OC_DATA_OFFSET_W'(req) * OC_DATA_OFFSET_W'(OC_REQ_BEATS * OC_COL_BYTES);
    if ((FRAMES_PER_SECTOR > 1) && frame) begin
      offset = offset + OC_DATA_OFFSET_W'(FRAME_DATA_BYTES);
    end
    return offset;
  endfunction

  // first quad and end byte of a frame's metadata in its first bus word, and the beat count
  function automatic cel_oc_meta_place_t oc_meta_place(logic [6:0] meta_len, logic frame,
                                                       logic [OC_COL_BYTES_LOG2-1:0] meta_addr_low);
    cel_oc_meta_place_t                 place;
    logic               [OC_META_W-1:0] meta;
    logic               [OC_META_W-1:0] start;
    meta = oc_frame_meta(meta_len);
    start = OC_META_W'(meta_addr_low) + oc_meta_rel(meta_len, frame);
    place.quad = OC_QUAD_W'(start >> 2);
    place.stop = OC_META_END_W'({place.quad, 2'b00}) + OC_META_END_W'(meta);
    place.beats = (meta == '0) ? '0 : OC_META_BEATS_W'(
        (place.stop + OC_META_END_W'(OC_COL_BYTES - 1)) >> OC_COL_BYTES_LOG2);
    return place;
  endfunction

  function automatic cel_oc_geometry_t oc_geometry(logic [6:0] meta_len, logic frame,
                                                   logic [OC_COL_BYTES_LOG2-1:0] meta_addr_low,
                                                   logic [MB_W-1:0] mb, logic [COL_W-1:0] nb);
    cel_oc_geometry_t                   geometry;
    cel_oc_meta_place_t                 place;
    logic               [OC_META_W-1:0] meta;
    meta = oc_frame_meta(meta_len);
    place = oc_meta_place(meta_len, frame, meta_addr_low);
    geometry.last_payload = OC_POS_W'(OC_DATA_COLS) + OC_POS_W'(meta >> OC_COL_BYTES_LOG2);
    geometry.last_word = geometry.last_payload + OC_POS_W'(mb);
    geometry.kb = nb - COL_W'(mb);
    geometry.crc_quad = OC_QUAD_W'(meta >> 2);
    geometry.meta_quad = place.quad;
    geometry.meta_end = place.stop;
    geometry.meta_beats = place.beats;
    return geometry;
  endfunction

  // soft-data bytes of a frame: a 4-bit llr for each of its P + mb*Z transmitted bits
  function automatic logic [OC_SOFT_BYTES_W-1:0] oc_soft_bytes(logic [6:0] meta_len,
                                                               logic [MB_W-1:0] mb);
    logic [OC_SOFT_BYTES_W-1:0] payload;
    payload = OC_SOFT_BYTES_W'(FB_LLR_W) * (OC_SOFT_BYTES_W'(FRAME_DATA_BYTES + CRC_BYTES) +
                                            OC_SOFT_BYTES_W'(oc_frame_meta(meta_len)));
    return payload + OC_SOFT_BYTES_W'(mb) * OC_SOFT_BYTES_W'(Z * FB_LLR_W / 8);
  endfunction

  // half beats of soft data in the last payload column, whose payload ends with the crc quad
  function automatic logic [OC_HALF_W-1:0] oc_soft_halves(logic [OC_QUAD_W-1:0] crc_quad);
    return OC_HALF_W'(((32'(crc_quad) + 1) * 4 * FB_LLR_W) >> (OC_COL_BYTES_LOG2 - 1));
  endfunction

endpackage
