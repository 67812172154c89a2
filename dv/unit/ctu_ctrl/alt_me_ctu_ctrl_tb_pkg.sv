package alt_me_ctu_ctrl_tb_pkg;

  import alt_me_pkg::*;

  // register offsets
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegQueueWatermark = 12'h018;
  localparam logic [11:0] RegDebug = 12'h01C;
  localparam logic [11:0] RegOpC0 = 12'h020;
  localparam logic [11:0] RegOpC6 = 12'h024;
  localparam logic [11:0] RegOpC10 = 12'h028;
  localparam logic [11:0] RegPerfCtus = 12'h030;
  localparam logic [11:0] RegPerfBusy = 12'h034;
  localparam logic [11:0] RegRefBaseLo = 12'h040;
  localparam logic [11:0] RegRefBaseHi = 12'h044;
  localparam logic [11:0] RegCurBaseLo = 12'h048;
  localparam logic [11:0] RegCurBaseHi = 12'h04C;
  localparam logic [11:0] RegPitch = 12'h050;
  localparam logic [11:0] RegPicSize = 12'h054;
  localparam logic [11:0] RegCtuPos = 12'h060;
  localparam logic [11:0] RegCtuTag = 12'h064;
  localparam logic [11:0] RegLambda = 12'h068;
  localparam logic [11:0] RegMvp = 12'h06C;
  localparam logic [11:0] RegMode = 12'h070;
  localparam logic [11:0] RegPush = 12'h074;

  localparam int RegisterWords = 1024;

  typedef enum int {
    AccessNone,
    AccessRo,
    AccessRw,
    AccessRw1c,
    AccessWo
  } access_e;

  // register map as the interface specification gives it
  function automatic access_e register_access(input int word);
    case (word * 4)
      RegId, RegVersion, RegStatus, RegPerfCtus, RegPerfBusy: return AccessRo;
      RegIrqStatus: return AccessRw1c;
      RegPush: return AccessWo;
      RegCtrl, RegIrqEnable, RegQueueWatermark, RegDebug, RegOpC0, RegOpC6, RegOpC10,
          RegRefBaseLo, RegRefBaseHi, RegCurBaseLo, RegCurBaseHi, RegPitch, RegPicSize,
          RegCtuPos, RegCtuTag, RegLambda, RegMvp, RegMode:
      return AccessRw;
      default: return AccessNone;
    endcase
  endfunction

  function automatic logic [31:0] register_writable(input int word);
    case (word * 4)
      RegCtrl: return 32'h0000_0001;
      RegIrqEnable, RegQueueWatermark, RegOpC0, RegOpC6, RegOpC10: return 32'h0000_000F;
      RegDebug: return 32'h0000_0001;
      RegRefBaseLo, RegCurBaseLo, RegPitch, RegMvp: return 32'hFFFF_FFFF;
      RegRefBaseHi, RegCurBaseHi: return 32'h0000_00FF;
      RegPicSize: return 32'h3FFF_3FFF;
      RegCtuPos: return 32'h007F_007F;
      RegCtuTag: return 32'h0000_FFFF;
      RegLambda: return 32'h00FF_FFFF;
      RegMode: return 32'h0007_FF3F;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] register_reset(input int word);
    case (word * 4)
      RegId: return 32'h414D_4531;
      RegVersion: return 32'h0001_0001;
      RegQueueWatermark: return 32'h2;
      RegOpC0, RegOpC6, RegOpC10: return 32'hF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(input logic [3:0] strobe);
    logic [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  function automatic int popcount4(input logic [3:0] value);
    return int'(value[0]) + int'(value[1]) + int'(value[2]) + int'(value[3]);
  endfunction

  function automatic int floor_mod(input int value, input int modulus);
    return ((value % modulus) + modulus) % modulus;
  endfunction

  // z-order index of block (bx, by) counted in blocks
  function automatic int zorder(input int bx, input int by);
    int index;
    index = 0;
    for (int b = 0; b < 3; b++) begin
      index += ((bx >> b) & 1) << (2 * b);
      index += ((by >> b) & 1) << (2 * b + 1);
    end
    return index;
  endfunction

  typedef enum int {
    BlockInside,
    BlockCrossing,
    BlockAbsent
  } block_state_e;

  function automatic block_state_e block_state(input int x, input int y, input int n, input int w,
                                               input int h);
    if (x >= w || y >= h) return BlockAbsent;
    if (x + n <= w && y + n <= h) return BlockInside;
    return BlockCrossing;
  endfunction

  function automatic void set_map_bit(inout me_block_map_t map, input int size, input int index,
                                      input logic value);
    case (size)
      0: map.map8[index] = value;
      1: map.map16[index] = value;
      2: map.map32[index] = value;
      default: map.map64 = value;
    endcase
  endfunction

  // inside and search maps of a ctu, in picture samples
  function automatic void block_maps(input int w, input int h, input int ctu_x, input int ctu_y,
                                     input logic [3:0] sizes, output me_block_map_t inside_map,
                                     output me_block_map_t search_map);
    int x0;
    int y0;
    inside_map = '0;
    search_map = '0;
    x0 = 64 * ctu_x;
    y0 = 64 * ctu_y;
    for (int size = 0; size < 4; size++) begin
      int n;
      int grid;
      n = 8 << size;
      grid = 64 / n;
      for (int by = 0; by < grid; by++) begin
        for (int bx = 0; bx < grid; bx++) begin
          logic in_picture;
          logic searched;
          in_picture = block_state(x0 + bx * n, y0 + by * n, n, w, h) == BlockInside;
          searched   = 1'b0;
          if (in_picture && sizes[size]) begin
            searched = 1'b1;
          end else if (in_picture && size < 3) begin
            logic smaller_enabled;
            logic parent_crosses;
            smaller_enabled = 1'b0;
            for (int below = 0; below < size; below++) smaller_enabled |= sizes[below];
            parent_crosses = block_state(x0 + (bx / 2) * 2 * n, y0 + (by / 2) * 2 * n, 2 * n, w,
                                         h) == BlockCrossing;
            searched = parent_crosses && !smaller_enabled;
          end
          set_map_bit(inside_map, size, zorder(bx, by), in_picture);
          set_map_bit(search_map, size, zorder(bx, by), searched);
        end
      end
    end
  endfunction

endpackage
