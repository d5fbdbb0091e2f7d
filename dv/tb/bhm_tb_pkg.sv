package bhm_tb_pkg;

  import bhm_pkg::*;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0]            len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
  } axi_cmd_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } axi_wbeat_t;

  typedef enum int {
    LINE_OK,
    LINE_HOLE,
    LINE_RANGE
  } line_kind_e;

  // address of one beat, per the AXI4 burst rules
  function automatic logic [AXI_ADDR_W-1:0] beat_addr(axi_cmd_t cmd, int unsigned beat);
    longint unsigned bytes;
    longint unsigned total;
    longint unsigned aligned;
    longint unsigned lower;
    longint unsigned addr;
    bytes   = 64'd1 << cmd.size;
    total   = bytes * (longint'(cmd.len) + 1);
    aligned = cmd.addr & ~(bytes - 1);
    case (cmd.burst)
      AXI_BURST_FIXED: addr = cmd.addr;
      AXI_BURST_WRAP: begin
        lower = cmd.addr & ~(total - 1);
        addr  = aligned + beat * bytes;
        if (addr >= lower + total) addr = addr - total;
      end
      default: addr = (beat == 0) ? cmd.addr : aligned + beat * bytes;
    endcase
    return AXI_ADDR_W'(addr);
  endfunction

  // byte lanes that a beat may use
  function automatic logic [AXI_STRB_W-1:0] beat_lanes(axi_cmd_t cmd, int unsigned beat);
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned bytes;
    int unsigned lower;
    int unsigned upper;
    logic [AXI_STRB_W-1:0] lanes;
    addr  = beat_addr(cmd, beat);
    bytes = 1 << cmd.size;
    lower = int'(addr % AXI_STRB_W);
    upper = int'((addr & ~AXI_ADDR_W'(bytes - 1)) % AXI_STRB_W) + bytes - 1;
    lanes = '0;
    for (int unsigned i = lower; i <= upper; i++) lanes[i] = 1'b1;
    return lanes;
  endfunction

  function automatic logic [LINE_ADDR_W-1:0] line_of(logic [AXI_ADDR_W-1:0] addr);
    return addr[AXI_ADDR_W-1:LINE_OFFSET_W];
  endfunction

  // the last beat of a run of beats that fall on one line
  function automatic bit segment_ends(axi_cmd_t cmd, int unsigned beat);
    if (beat == cmd.len) return 1'b1;
    return line_of(beat_addr(cmd, beat)) != line_of(beat_addr(cmd, beat + 1));
  endfunction

  // legal burst from an address, a size and a wanted length, kept inside 4 KB
  function automatic axi_cmd_t make_cmd(logic [AXI_ID_W-1:0] id, logic [AXI_ADDR_W-1:0] addr,
                                        int unsigned len, int unsigned size, axi_burst_e burst);
    axi_cmd_t cmd;
    longint unsigned bytes;
    longint unsigned room;
    bytes = 64'd1 << size;
    cmd.id = id;
    cmd.size = 3'(size);
    cmd.burst = burst;
    cmd.lock = 1'b0;
    if (len > 255) len = 255;
    case (burst)
      AXI_BURST_WRAP: begin
        cmd.addr = addr & ~AXI_ADDR_W'(bytes - 1);
        cmd.len  = 8'(len);
      end
      AXI_BURST_FIXED: begin
        cmd.addr = addr;
        cmd.len  = 8'((len > 15) ? 15 : len);
      end
      default: begin
        cmd.addr = addr;
        room = (4096 - (addr & 12'hfff) + ((addr & (bytes - 1)))) / bytes;
        if (room == 0) room = 1;
        cmd.len = 8'((len + 1 > room) ? room - 1 : len);
      end
    endcase
    return cmd;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_data();
    logic [AXI_DATA_W-1:0] data;
    for (int i = 0; i < AXI_DATA_W / 32; i++) data[i*32+:32] = $urandom();
    return data;
  endfunction

endpackage
