module tb_map
  import ntw_pkg::*;
  import combine_model_pkg::*;
  import combine_encode_pkg::*;
#(
    parameter int unsigned Width  = 64,
    parameter int unsigned Seed   = 1,
    parameter int unsigned Rounds = 20000
);

  localparam int unsigned MapBits = 2 * Width + 6;
  localparam int unsigned ChainLength = 4;

  opcode_e op;
  logic size64;
  logic half;
  logic [Width-1:0] operand;
  logic [Width-1:0] value;
  logic [MapBits-1:0] op_map;
  family_e key_family;
  logic key_two_lane;
  logic flexible;
  logic narrow_constant;
  logic [Width-1:0] op_result;
  logic [MapBits-1:0] chain_map[ChainLength];
  logic [MapBits-1:0] prefix_map[ChainLength];
  logic [Width-1:0] prefix_result[ChainLength];

  int unsigned checks;
  int unsigned errors;

  ntw_map_from_op #(
      .Width(Width)
  ) u_from_op (
      .op(op),
      .size64(size64),
      .half(half),
      .operand(operand),
      .map(op_map),
      .key_family(key_family),
      .key_two_lane(key_two_lane),
      .flexible(flexible),
      .narrow_constant(narrow_constant)
  );

  ntw_map_apply #(
      .Width(Width)
  ) u_apply_op (
      .map(op_map),
      .value(value),
      .result(op_result)
  );

  assign prefix_map[0] = chain_map[0];

  for (genvar i = 0; i < ChainLength; i++) begin : g_chain
    if (i > 0) begin : g_compose
      ntw_map_compose #(
          .Width(Width)
      ) u_compose (
          .first_map(prefix_map[i-1]),
          .second_map(chain_map[i]),
          .composed_map(prefix_map[i])
      );
    end
    ntw_map_apply #(
        .Width(Width)
    ) u_apply (
        .map(prefix_map[i]),
        .value(value),
        .result(prefix_result[i])
    );
  end

  function automatic logic [63:0] random_word();
    return {32'($urandom()), 32'($urandom())} & width_mask(Width);
  endfunction

  // operands biased toward the edges where carries and compares go wrong
  function automatic logic [63:0] random_value();
    case ($urandom_range(
        7
    ))
      0: return '0;
      1: return width_mask(Width);
      2: return 64'd1 << (Width - 1);
      3: return (64'd1 << (Width / 2 - 1)) | (64'd1 << (Width - 1));
      4: return 64'($urandom_range(3));
      default: return random_word();
    endcase
  endfunction

  function automatic bit coin();
    return $urandom_range(1) != 0;
  endfunction

  function automatic opcode_e random_op_of(input op_class_e key);
    case (key)
      CLASS_ADD_WORD, CLASS_ADD_LANES: return OP_ADD;
      CLASS_BOOL: return opcode_e'($urandom_range(32'(OP_XOR), 32'(OP_AND)));
      CLASS_SCLAMP_WORD, CLASS_SCLAMP_LANES: return coin() ? OP_SMIN : OP_SMAX;
      default: return coin() ? OP_UMIN : OP_UMAX;
    endcase
  endfunction

  task automatic check(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20) begin
        $display("error: %s got %h want %h", what, got, want);
      end
    end
  endtask

  // single operations through from_op and apply
  task automatic single_ops();
    opcode_e ops[11] = '{
        OP_LOAD,
        OP_STORE,
        OP_SWAP,
        OP_ADD,
        OP_AND,
        OP_OR,
        OP_XOR,
        OP_SMIN,
        OP_SMAX,
        OP_UMIN,
        OP_UMAX
    };
    op_class_e op_class;
    for (int unsigned round = 0; round < Rounds; round++) begin
      op = ops[$urandom_range(10)];
      size64 = coin();
      half = coin();
      operand = Width'(random_value());
      value = Width'(random_value());
      #1;
      check($sformatf(
            "%s size64 %0d half %0d operand %h value %h", op.name(), size64, half, operand, value),
            64'(op_result), apply_op(Width, op, size64, half, 64'(operand), 64'(value)));
      op_class = class_of(op, size64);
      check("flexible", 64'(flexible), 64'(is_flexible(op_class)));
      check("narrow constant", 64'(narrow_constant), 64'(op_class == CLASS_CONST_HALF));
      if (!is_flexible(op_class)) begin
        check("key family", 64'(key_family), 64'(family_of(op_class)));
        check("key lanes", 64'(key_two_lane), 64'(lanes_of(op_class)));
      end
    end
  endtask

  // chains of one segment key composed and applied
  task automatic chains();
    op_class_e keys[7] = '{
        CLASS_ADD_WORD,
        CLASS_ADD_LANES,
        CLASS_BOOL,
        CLASS_SCLAMP_WORD,
        CLASS_SCLAMP_LANES,
        CLASS_UCLAMP_WORD,
        CLASS_UCLAMP_LANES
    };
    op_class_e key;
    opcode_e chain_op;
    logic chain_size64;
    logic chain_half;
    logic [63:0] chain_operand;
    logic [63:0] serial;
    for (int unsigned round = 0; round < Rounds; round++) begin
      key = keys[$urandom_range(6)];
      value = Width'(random_value());
      serial = 64'(value);
      for (int unsigned i = 0; i < ChainLength; i++) begin
        chain_half = coin();
        chain_operand = random_value();
        case ($urandom_range(
            5
        ))
          0: begin
            chain_op = OP_LOAD;
            chain_size64 = 1'b1;
          end
          1: begin
            chain_op = coin() ? OP_STORE : OP_SWAP;
            chain_size64 = is_word_mode(key) ? 1'b1 : coin();
          end
          default: begin
            chain_op = random_op_of(key);
            chain_size64 = (key == CLASS_BOOL) ? coin() : !lanes_of(key);
          end
        endcase
        chain_map[i] = MapBits'(
            pack_map(Width, encode(Width, chain_op, chain_size64, chain_half, chain_operand, key)));
        serial = apply_op(Width, chain_op, chain_size64, chain_half, chain_operand, serial);
        #1;
        check($sformatf("chain %s step %0d %s", key.name(), i, chain_op.name()),
              64'(prefix_result[i]), serial);
        #1;
      end
    end
  endtask

  // min after max with crossed bounds gives a constant
  task automatic crossed_clamp();
    logic [63:0] low_bound;
    logic [63:0] high_bound;
    for (int unsigned round = 0; round < Rounds / 10; round++) begin
      high_bound = random_word() >> 1;
      low_bound  = high_bound + 1 + (64'($urandom()) & (width_mask(Width) >> 2));
      low_bound &= width_mask(Width);
      if (low_bound <= high_bound) continue;
      chain_map[0] = MapBits
          '(pack_map(Width, encode(Width, OP_UMAX, 1'b1, 1'b0, low_bound, CLASS_UCLAMP_WORD)));
      chain_map[1] = MapBits
          '(pack_map(Width, encode(Width, OP_UMIN, 1'b1, 1'b0, high_bound, CLASS_UCLAMP_WORD)));
      chain_map[2] = MapBits'(pack_map(Width, identity_map()));
      chain_map[3] = chain_map[2];
      value = Width'(random_value());
      #1;
      check("crossed bounds low", 64'(prefix_map[1][2*Width-1:Width]), high_bound);
      check("crossed bounds high", 64'(prefix_map[1][Width-1:0]), high_bound);
      check("crossed bounds apply", 64'(prefix_result[3]), high_bound);
    end
  endtask

  initial begin
    checks = 0;
    errors = 0;
    void'($urandom(Seed));
    single_ops();
    chains();
    crossed_clamp();
    $display("tb_map width %0d: %0d checks, %0d errors", Width, checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $fatal(1);
    end
    $finish;
  end

endmodule
