// =============================================================================
// tb_datapath_vectors.svh : vector memories and lane helpers
// =============================================================================

// -----------------------------------------------------------------------------
// Sizes
// -----------------------------------------------------------------------------
localparam int BEAT_W       = 1024;
localparam int LANES        = BEAT_W / 8;
localparam int WIDE_W       = 32 * LANES;
localparam int GROUP_MAX    = kin_pkg::MAX_CHILDREN;
localparam int MAX_DP_CASES = 6144;
localparam int MAX_CB_CASES = 2048;
localparam int MAX_GR_CASES = 512;

// -----------------------------------------------------------------------------
// Vector memories
// -----------------------------------------------------------------------------
logic [31:0]       dp_control      [MAX_DP_CASES];
logic [BEAT_W-1:0] dp_operand      [MAX_DP_CASES*8];
logic [BEAT_W-1:0] dp_result       [MAX_DP_CASES];
logic [WIDE_W-1:0] dp_wide         [MAX_DP_CASES];
logic [LANES-1:0]  dp_wide_present [MAX_DP_CASES];

logic [31:0]       cb_control      [MAX_CB_CASES];
logic [WIDE_W-1:0] cb_partial      [MAX_CB_CASES*4];
logic [BEAT_W-1:0] cb_result       [MAX_CB_CASES];

logic [31:0]       gr_control      [MAX_GR_CASES];
logic [31:0]       gr_present      [MAX_GR_CASES];
logic [BEAT_W-1:0] gr_operand      [MAX_GR_CASES*GROUP_MAX];
logic [BEAT_W-1:0] gr_result       [MAX_GR_CASES];

logic [31:0]       vector_counts   [3];
int                dp_cases;
int                cb_cases;
int                gr_cases;

// -----------------------------------------------------------------------------
// Loading
// -----------------------------------------------------------------------------
function automatic string vector_path(input string name);
  string folder;
  int    handle;

  if (!$value$plusargs("vectors=%s", folder)) begin
    $display("TEST FAILED: no +vectors=<folder> plusarg");
    $fatal(1);
  end
  handle = $fopen({folder, "/", name}, "r");
  if (handle == 0) begin
    $display("TEST FAILED: cannot open %s/%s", folder, name);
    $fatal(1);
  end
  $fclose(handle);
  return {folder, "/", name};
endfunction

// Control words are cleared before loading and every loaded one must decode,
// so a short control file fails instead of leaving random entries behind.
function automatic bit control_ok(input logic [31:0] control);
  return control[7:0] <= 8'd5 && control[15:8] <= 8'd2 && control[31:24] >= 8'd1
         && control[31:24] <= 8'd128;
endfunction

task automatic load_vectors(input bit datapath, input bit combiner, input bit groups);
  foreach (vector_counts[i]) vector_counts[i] = '0;
  foreach (dp_control[i]) dp_control[i] = '0;
  foreach (cb_control[i]) cb_control[i] = '0;
  foreach (gr_control[i]) gr_control[i] = '0;

  $readmemh(vector_path("counts.hex"), vector_counts);
  dp_cases = int'(vector_counts[0]);
  cb_cases = int'(vector_counts[1]);
  gr_cases = int'(vector_counts[2]);
  if (dp_cases > MAX_DP_CASES || cb_cases > MAX_CB_CASES || gr_cases > MAX_GR_CASES) begin
    $display("TEST FAILED: case counts %0d %0d %0d exceed the memories", dp_cases, cb_cases, gr_cases);
    $fatal(1);
  end

  if (datapath) begin
    $readmemh(vector_path("dp_control.hex"), dp_control);
    $readmemh(vector_path("dp_operand.hex"), dp_operand);
    $readmemh(vector_path("dp_result.hex"), dp_result);
    $readmemh(vector_path("dp_wide.hex"), dp_wide);
    $readmemh(vector_path("dp_wide_present.hex"), dp_wide_present);
    for (int i = 0; i < dp_cases; i++) begin
      if (!control_ok(dp_control[i])) begin
        $display("TEST FAILED: datapath case %0d has control word %08h", i, dp_control[i]);
        $fatal(1);
      end
    end
  end

  if (combiner) begin
    $readmemh(vector_path("cb_control.hex"), cb_control);
    $readmemh(vector_path("cb_partial.hex"), cb_partial);
    $readmemh(vector_path("cb_result.hex"), cb_result);
    for (int i = 0; i < cb_cases; i++) begin
      if (!control_ok(cb_control[i])) begin
        $display("TEST FAILED: combiner case %0d has control word %08h", i, cb_control[i]);
        $fatal(1);
      end
    end
  end

  if (groups) begin
    $readmemh(vector_path("gr_control.hex"), gr_control);
    $readmemh(vector_path("gr_present.hex"), gr_present);
    $readmemh(vector_path("gr_operand.hex"), gr_operand);
    $readmemh(vector_path("gr_result.hex"), gr_result);
    for (int i = 0; i < gr_cases; i++) begin
      if (!control_ok(gr_control[i])) begin
        $display("TEST FAILED: group case %0d has control word %08h", i, gr_control[i]);
        $fatal(1);
      end
    end
  end
endtask

// -----------------------------------------------------------------------------
// Lane helpers
// -----------------------------------------------------------------------------
function automatic int elem_bytes(input logic [7:0] dtype);
  case (dtype)
    8'd0, 8'd5: return 4;
    8'd1, 8'd2: return 2;
    default:    return 1;
  endcase
endfunction

function automatic int lanes_of(input logic [7:0] dtype);
  return LANES / elem_bytes(dtype);
endfunction

function automatic logic [31:0] element(input logic [BEAT_W-1:0] beat, input logic [7:0] dtype,
                                        input int lane);
  int          size;
  logic [31:0] mask;

  size = elem_bytes(dtype);
  mask = (size == 4) ? 32'hFFFF_FFFF : (size == 2) ? 32'h0000_FFFF : 32'h0000_00FF;
  return 32'(beat >> (lane * 8 * size)) & mask;
endfunction

function automatic logic [31:0] wide_lane(input logic [WIDE_W-1:0] wide, input int lane);
  return wide[32*lane+:32];
endfunction

function automatic bit is_nan32(input logic [31:0] value);
  return value[30:23] == 8'hFF && value[22:0] != '0;
endfunction

function automatic string dtype_name(input logic [7:0] dtype);
  case (dtype)
    8'd0:    return "fp32";
    8'd1:    return "bf16";
    8'd2:    return "fp16";
    8'd3:    return "e4m3";
    8'd4:    return "e5m2";
    8'd5:    return "int32";
    default: return "reserved";
  endcase
endfunction

function automatic string opcode_name(input logic [7:0] opcode);
  case (opcode)
    8'd0:    return "sum";
    8'd1:    return "min";
    8'd2:    return "max";
    default: return "reserved";
  endcase
endfunction

// A lone present child reaches o_wide unchanged, and the widened bits of a
// narrow NaN payload are not defined, so such a lane only has to be a NaN.
function automatic bit wide_lane_matches(input logic [7:0] dtype, input logic [7:0] present,
                                         input logic [31:0] expected, input logic [31:0] seen);
  if (dtype != 8'd0 && dtype != 8'd5 && $countones(present) == 1 && is_nan32(expected)) begin
    return is_nan32(seen);
  end
  return seen == expected;
endfunction

// First differing element lane of two result beats, or -1
function automatic int first_bad_lane(input logic [BEAT_W-1:0] expected, input logic [BEAT_W-1:0] seen,
                                      input logic [7:0] dtype, input int from_lane);
  for (int k = from_lane; k < lanes_of(dtype); k++) begin
    if (element(expected, dtype, k) != element(seen, dtype, k)) begin
      return k;
    end
  end
  return -1;
endfunction
