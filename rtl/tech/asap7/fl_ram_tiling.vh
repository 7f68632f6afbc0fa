// fl_ram_tiling.vh: macro tiling and the flops-or-macros choice of the ASAP7 RAM wrappers,
// included inside fl_ram_sp and fl_ram_1r1w (rtl/tech/asap7). The including module defines
// DEPTH, WIDTH, NUM_MACROS and the macro table functions macro_depth, macro_width and
// macro_footprint (words, bits, footprint with a 2 um halo in 0.1 um2, from the platform LEF).
// Defines: MACRO_SEL (the tiling of the smallest area), N_BANKS x N_SLICES macros of M_DEPTH x
// M_WIDTH, BANK_W, PAD_W, and USE_MACRO (1: the tiling; 0: a flop array).

    // Arrays above 4096 bits are not mapped to flops by the flow (SYNTH_MEMORY_MAX_BITS).
    localparam integer FLOP_MAX_BITS = 4096;
    // Area of an array in flops per stored bit, in 0.001 um2 (ASAP7 RVT, SS Liberty): the flop
    // (DFFHQx4_ASAP7_75t_R, 0.3645 um2; the flow maps every flop to it) and its share of the
    // write-enable and read multiplexers (0.34 um2 per bit: Yosys with ABC on the SS library
    // gave 0.29 to 0.34 um2 of logic per bit for the flop arrays 8 x 256 and 16 x 256). The
    // read register is left out of both sides: the flop array and the tiling each have one.
    localparam integer FLOP_BIT_AREA = 365;
    localparam integer FLOP_MUX_AREA = 340;
    // Placement cost per macro (power straps, pin access), in 0.1 um2.
    localparam integer MACRO_OVERHEAD = 2000;

    function integer ceil_div;
        input integer num;
        input integer den;
        begin
            ceil_div = (num + den - 1) / den;
        end
    endfunction

    // Area of the tiling of depth x width from macro sel, in 0.1 um2.
    function integer tiling_cost;
        input integer sel;
        input integer depth;
        input integer width;
        integer count;
        begin
            count = ceil_div(depth, macro_depth(sel)) * ceil_div(width, macro_width(sel));
            tiling_cost = count * (macro_footprint(sel) + MACRO_OVERHEAD);
        end
    endfunction

    function integer best_macro;
        input integer depth;
        input integer width;
        integer sel;
        integer cost;
        integer best_cost;
        begin
            best_macro = 0;
            best_cost  = 0;
            for (sel = 0; sel < NUM_MACROS; sel = sel + 1) begin
                cost = tiling_cost(sel, depth, width);
                if ((sel == 0) || (cost < best_cost)) begin
                    best_macro = sel;
                    best_cost  = cost;
                end
            end
        end
    endfunction

    localparam integer BITS = DEPTH * WIDTH;
    localparam integer MACRO_SEL = best_macro(DEPTH, WIDTH);
    // Flops or macros by area, in 0.1 um2; arrays the flow cannot keep in flops take macros.
    localparam integer MACRO_AREA = tiling_cost(MACRO_SEL, DEPTH, WIDTH);
    localparam integer FLOP_BITS = (BITS > FLOP_MAX_BITS) ? 0 : BITS;
    localparam integer FLOP_AREA = ceil_div(FLOP_BITS * (FLOP_BIT_AREA + FLOP_MUX_AREA), 100);
    localparam integer USE_MACRO = ((BITS > FLOP_MAX_BITS) || (MACRO_AREA < FLOP_AREA)) ? 1 : 0;
    localparam integer M_DEPTH = macro_depth(MACRO_SEL);
    localparam integer M_WIDTH = macro_width(MACRO_SEL);
    localparam integer M_ADDR_W = $clog2(M_DEPTH);
    localparam integer N_BANKS = ceil_div(DEPTH, M_DEPTH);
    localparam integer N_SLICES = ceil_div(WIDTH, M_WIDTH);
    localparam integer BANK_W = (N_BANKS > 1) ? $clog2(N_BANKS) : 1;
    localparam integer PAD_W = N_SLICES * M_WIDTH;
