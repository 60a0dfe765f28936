// Line address to channel, subchannel and DRAM address by bit selects
module mch_addr_map
  import mch_pkg::*;
#(
    parameter int NUM_CHANNELS = 2
) (
    input  logic           [ADDR_W-1:0] ingress_map_addr_i,
    input  mch_map_cfg_t                regs_map_cfg_i,
    output logic                        map_ingress_channel_o,
    output logic                        map_ingress_subch_o,
    output mch_dram_addr_t              map_ingress_dram_o
);

  localparam int SEL_RANGE = 1 << MAP_SEL_W;

  // Selects past the top address bit land in the zero padding
  logic [ SEL_RANGE-1:0] addr_padded;
  logic [MAP_FIELDS-1:0] field_bit;

  assign addr_padded = SEL_RANGE'(ingress_map_addr_i);

  for (genvar field = 0; field < MAP_FIELDS; field++) begin : g_field
    assign field_bit[field] = addr_padded[regs_map_cfg_i.sel[field]];
  end

  if (NUM_CHANNELS > 1) begin : g_channel
    assign map_ingress_channel_o = field_bit[MAP_CHANNEL];
  end else begin : g_single_channel
    logic unused_channel_bit;

    assign map_ingress_channel_o = 1'b0;
    assign unused_channel_bit    = field_bit[MAP_CHANNEL];
  end

  assign map_ingress_subch_o = field_bit[MAP_SUBCH];
  assign map_ingress_dram_o = '{
          bg: field_bit[MAP_BG+:BG_W],
          bank: field_bit[MAP_BANK+:BANK_W],
          row: field_bit[MAP_ROW+:ROW_W],
          col: field_bit[MAP_COL+:COL_W]
      };

endmodule
