// Split adder tree

module tbx_split_tree #(
    parameter int unsigned PRODUCTS  = 16,
    parameter bit          ADD_HALF  = 1'b0,
    parameter int unsigned DATA_BITS = 16,
    parameter int unsigned COEF_BITS = 16,
    parameter int unsigned SPLIT     = 8,
    parameter int unsigned FRAC      = 14,
    parameter int unsigned HIGH_BITS = 20
) (
    input  logic                        clk,
    input  logic signed [DATA_BITS-1:0] data     [PRODUCTS],
    input  logic signed [COEF_BITS-1:0] coef     [PRODUCTS],
    output logic signed [HIGH_BITS-1:0] sum_high,
    output logic        [   FRAC+1:0]   sum_low
);

  localparam int unsigned TERMS = PRODUCTS + (ADD_HALF ? 1 : 0);
  localparam int unsigned LOW_BITS = FRAC + 2;
  localparam int unsigned CARRY_BITS = 3;
  localparam int unsigned HIGH_PP_BITS = DATA_BITS - SPLIT + COEF_BITS;
  localparam int unsigned LOW_PP_BITS = SPLIT + 1 + COEF_BITS;
  localparam int unsigned PP_SHIFT = FRAC - SPLIT;

  typedef logic signed [HIGH_BITS-1:0] high_t;
  typedef logic [FRAC-1:0] frac_t;
  typedef logic [LOW_BITS-1:0] low_t;

  // A product kept as the partial products of the high and the low byte of the data:
  // high * 2^SPLIT + low
  typedef struct packed {
    logic signed [HIGH_PP_BITS-1:0] high;
    logic signed [LOW_PP_BITS-1:0]  low;
  } pprod_t;

  // A sum kept as high * 2^FRAC + low, where the top bits of low are carries that the next
  // level moves into its high half. No add is then wider than the high half or FRAC + 2 bits.
  typedef struct packed {
    high_t high;
    low_t  low;
  } part_t;

  localparam pprod_t HALF = '{high: '0, low: LOW_PP_BITS'(1) << (FRAC - 1)};

  function automatic pprod_t multiply(input logic signed [DATA_BITS-1:0] value,
                                      input logic signed [COEF_BITS-1:0] weight);
    logic signed [DATA_BITS-SPLIT-1:0] value_high;
    logic signed [            SPLIT:0] value_low;
    pprod_t                            product;
    value_high   = value[DATA_BITS-1:SPLIT];
    value_low    = {1'b0, value[SPLIT-1:0]};
    product.high = HIGH_PP_BITS'(value_high) * HIGH_PP_BITS'(weight);
    product.low  = LOW_PP_BITS'(value_low) * LOW_PP_BITS'(weight);
    return product;
  endfunction

  // Each of the four terms below the cut is under 2^FRAC, so their sum fits low_t
  function automatic part_t add_products(input pprod_t a, input pprod_t b);
    frac_t a_high_cut;
    frac_t b_high_cut;
    part_t sum;
    a_high_cut = {a.high[PP_SHIFT-1:0], SPLIT'(0)};
    b_high_cut = {b.high[PP_SHIFT-1:0], SPLIT'(0)};
    sum.high = high_t'(a.high >>> PP_SHIFT) + high_t'(b.high >>> PP_SHIFT)
        + high_t'(a.low >>> FRAC) + high_t'(b.low >>> FRAC);
    sum.low = low_t'(a_high_cut) + low_t'(b_high_cut) + low_t'(frac_t'(a.low))
        + low_t'(frac_t'(b.low));
    return sum;
  endfunction

  function automatic part_t add_parts(input part_t a, input part_t b);
    logic  [CARRY_BITS-1:0] carries;
    part_t                  sum;
    carries  = CARRY_BITS'(a.low[LOW_BITS-1:FRAC]) + CARRY_BITS'(b.low[LOW_BITS-1:FRAC]);
    sum.high = a.high + b.high + high_t'(carries);
    sum.low  = low_t'(frac_t'(a.low)) + low_t'(frac_t'(b.low));
    return sum;
  endfunction

  pprod_t product[PRODUCTS];
  part_t  node   [2:TERMS-1];
  part_t  root;

  // Multiply
  for (genvar i = 0; i < PRODUCTS; i++) begin : g_product
    always_ff @(posedge clk) begin
      product[i] <= multiply(data[i], coef[i]);
    end
  end

  // Add in pairs, node i taking nodes 2i and 2i + 1, and the first level the products
  for (genvar i = 2; i < TERMS; i++) begin : g_node
    if (i >= TERMS / 2 && 2 * i - TERMS + 1 < PRODUCTS) begin : g_pair
      always_ff @(posedge clk) begin
        node[i] <= add_products(product[2*i-TERMS], product[2*i-TERMS+1]);
      end
    end else if (i >= TERMS / 2) begin : g_half
      always_ff @(posedge clk) begin
        node[i] <= add_products(product[2*i-TERMS], HALF);
      end
    end else begin : g_upper
      always_ff @(posedge clk) begin
        node[i] <= add_parts(node[2*i], node[2*i+1]);
      end
    end
  end

  // Leave the last add to the owner's register
  assign root     = add_parts(node[2], node[3]);
  assign sum_high = root.high;
  assign sum_low  = root.low;

`ifndef SYNTHESIS
  if (TERMS < 4 || (TERMS & (TERMS - 1)) != 0) begin : g_terms_check
    $error("tbx_split_tree: %0d terms is not a power of two of at least 4", TERMS);
  end

  if (PP_SHIFT == 0 || SPLIT >= DATA_BITS) begin : g_split_check
    $error("tbx_split_tree: the split must lie inside the data and below the fraction");
  end
`endif

endmodule
