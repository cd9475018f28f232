// Tracking local parameters (include after mch_all.vh)

// context record fields
localparam integer MCH_TRK_USED_LSB = MCH_CTX_DESC_LSB + MCH_DESC_USED_LSB;
localparam integer MCH_TRK_PSPACE_LSB = MCH_CTX_DESC_LSB + MCH_DESC_PSPACE_LSB;
localparam integer MCH_TRK_PPER_LSB = MCH_CTX_DESC_LSB + MCH_DESC_PPERIOD_LSB;
localparam integer MCH_TRK_CP_LSB = MCH_CTX_DESC_LSB + MCH_DESC_CP_LSB;
localparam integer MCH_TRK_MASK_LSB = MCH_CTX_DESC_LSB + MCH_DESC_CHAINS_LSB;
localparam integer MCH_TRK_TSET_BIT = MCH_CTX_DESC_LSB + MCH_DESC_TSET_BIT;
localparam integer MCH_TRK_LOOP_LSB = MCH_CTX_SHD_LSB + 32 * MCH_SHD_TRK_LOOP;
localparam integer MCH_TRK_HYST_LSB = MCH_CTX_SHD_LSB + 32 * MCH_SHD_TRK_HYST;

// per-burst copy of those fields, kept by the walk and read by the estimate pipeline
localparam integer MCH_TRK_COPY_USED_LSB = 0;
localparam integer MCH_TRK_COPY_PSPACE_LSB = MCH_TRK_COPY_USED_LSB + MCH_USED_W;
localparam integer MCH_TRK_COPY_PPER_LSB = MCH_TRK_COPY_PSPACE_LSB + MCH_DESC_PSPACE_W;
localparam integer MCH_TRK_COPY_CP_LSB = MCH_TRK_COPY_PPER_LSB + MCH_DESC_PPERIOD_W;
localparam integer MCH_TRK_COPY_MASK_LSB = MCH_TRK_COPY_CP_LSB + MCH_CP_W;
localparam integer MCH_TRK_COPY_TSET_BIT = MCH_TRK_COPY_MASK_LSB + MCH_CHAINS;
localparam integer MCH_TRK_COPY_LOOP_LSB = MCH_TRK_COPY_TSET_BIT + 1;
localparam integer MCH_TRK_COPY_HYST_LSB = MCH_TRK_COPY_LOOP_LSB + 16;
localparam integer MCH_TRK_COPY_W = MCH_TRK_COPY_HYST_LSB + 8;

// pilot lattice: m = floor(n R / 2^20) with R = ceil(2^20 / Df)
localparam integer MCH_TRK_LRCP_W = 18;
localparam integer MCH_TRK_LRCP_SHIFT = 20;
localparam integer MCH_TRK_K_W = 13;

// phases: ramps in 2^-24 cycles, table index 10 bits, angles 2^-16 cycles
localparam integer MCH_TRK_RAMP_W = 24;
localparam integer MCH_TRK_HALF_W = 12;
localparam integer MCH_TRK_IDX_W = 10;
localparam integer MCH_TRK_ANG_W = 16;
localparam integer MCH_TRK_SINE_AW = 9;
localparam integer MCH_TRK_SINE_W = 15;
localparam integer MCH_TRK_TRIG_W = 16;

// pilot sums and the angle unit
localparam integer MCH_TRK_ACC_W = 40;
localparam integer MCH_TRK_PROD_W = 33;
localparam integer MCH_TRK_TERM_W = 31;
localparam integer MCH_TRK_CORDIC_W = 20;
localparam integer MCH_TRK_CORDIC_IN_W = 17;
localparam integer MCH_TRK_CORDIC_STEPS = 14;
localparam integer MCH_TRK_CORDIC_LAT = MCH_TRK_CORDIC_STEPS + 4;

// loop
localparam integer MCH_TRK_DRIFT_W = 16;
localparam integer MCH_TRK_RATE_W = 18;
localparam integer MCH_TRK_GAIN_W = 4;
localparam integer MCH_TRK_RU_W = 17;
localparam integer MCH_TRK_RS_W = 17;
localparam integer MCH_TRK_COUNT_W = 16;
localparam integer MCH_TRK_SNAP_LAG = 32;

// queues
localparam integer MCH_TRK_NAT_DEPTH = 8;
localparam integer MCH_TRK_NAT_AW = 3;
localparam integer MCH_TRK_EST_DEPTH = 8;
localparam integer MCH_TRK_EST_AW = 3;
localparam integer MCH_TRK_EST_LIMIT = 6;

// snapshot store: a ring of 64 entries per 256-bin channel-store block. The entry of lattice
// index m for data symbol j of a burst whose first block is B is (64 B + 2 m + (j mod 2)) mod
// 3,072. A write lands MCH_TRK_SNAP_WR_LAG cycles after it arrives, in the cycle in which a walk
// read issued one cycle after its arrival would reach the store, so the walk skips that cycle.
localparam integer MCH_TRK_SNAP_ENTRIES = 3072;
localparam integer MCH_TRK_SNAP_AW = 12;
localparam integer MCH_TRK_BASE_W = 6;
localparam integer MCH_TRK_SNAP_WR_LAG = 11;
localparam integer MCH_TRK_SNAP_W = MCH_CHAINS * MCH_CPLX_W;

// symbol parameters handed from the estimate half to the loop half
localparam integer MCH_TRK_SYM_W = MCH_TAG_W + MCH_SHIFT_W + MCH_TRK_RU_W + MCH_TRK_RS_W +
    MCH_TRK_RAMP_W + MCH_TRK_DRIFT_W + MCH_TRK_K_W + 2 + MCH_G_W + MCH_CP_W + MCH_NLOG2_W + 4 + 4 +
    MCH_TRK_GAIN_W + 8 +
    MCH_USED_W + MCH_DESC_PSPACE_W + MCH_PAT_W;
