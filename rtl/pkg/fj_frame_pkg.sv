// Frame geometry and coding settings, as loaded from the frame context
package fj_frame_pkg;
  import fj_pkg::*;
  import fj_regs_pkg::*;

  // The geometry sits in context words FcFormat to FcPrecinct1, which a unit
  // reads in that order
  localparam int unsigned GeometryWords = 7;

  typedef struct packed {
    format_e                                        format;
    logic [RegCfgFormatDepthWidth-1:0]              depth;
    mct_e                                           mct;
    filter_e                                        filter;
    logic [LevelW-1:0]                              levels;
    logic                                           block_32;
    logic                                           tile_parts;
    logic [LayerW-1:0]                              last_layer;
    logic [RegCfgFormatOrderWidth-1:0]              order;
    logic [CoordW-1:0]                              frame_width;
    logic [CoordW-1:0]                              frame_height;
    logic [TileWidthW-1:0]                          tile_width;
    logic [TileHeightW-1:0]                         tile_height;
    logic [RegCfgImageOffsetXWidth-1:0]             image_x;
    logic [RegCfgImageOffsetYWidth-1:0]             image_y;
    logic [RegCfgTileOffsetXWidth-1:0]              tile_x;
    logic [RegCfgTileOffsetYWidth-1:0]              tile_y;
    logic [MaxLevels:0][RegCfgPrecinct0R0Width-1:0] precincts;
  } frame_geometry_t;

  // One context word into the geometry; other words leave it as it is
  function automatic frame_geometry_t geometry_load(input frame_geometry_t geometry,
                                                    input logic [ContextWordW-1:0] word,
                                                    input logic [ContextDataW-1:0] data);
    frame_geometry_t loaded;
    loaded = geometry;
    case (word)
      FcFormat: begin
        loaded.format     = format_e'(data[RegCfgFormatFormatLsb+:RegCfgFormatFormatWidth]);
        loaded.depth      = data[RegCfgFormatDepthLsb+:RegCfgFormatDepthWidth];
        loaded.mct        = mct_e'(data[RegCfgFormatMctLsb+:RegCfgFormatMctWidth]);
        loaded.filter     = filter_e'(data[RegCfgFormatFilterLsb]);
        loaded.levels     = data[RegCfgFormatLevelsLsb+:RegCfgFormatLevelsWidth];
        loaded.block_32   = data[RegCfgFormatBlock32Lsb];
        loaded.tile_parts = data[RegCfgFormatTilePartsLsb];
        loaded.last_layer = data[RegCfgFormatLayersM1Lsb+:RegCfgFormatLayersM1Width];
        loaded.order      = data[RegCfgFormatOrderLsb+:RegCfgFormatOrderWidth];
      end
      FcFrameSize: begin
        loaded.frame_width  = data[RegCfgFrameSizeWidthLsb+:CoordW];
        loaded.frame_height = data[RegCfgFrameSizeHeightLsb+:CoordW];
      end
      FcTileSize: begin
        loaded.tile_width  = data[RegCfgTileSizeWidthLsb+:TileWidthW];
        loaded.tile_height = data[RegCfgTileSizeHeightLsb+:TileHeightW];
      end
      FcImageOffset: begin
        loaded.image_x = data[RegCfgImageOffsetXLsb+:RegCfgImageOffsetXWidth];
        loaded.image_y = data[RegCfgImageOffsetYLsb+:RegCfgImageOffsetYWidth];
      end
      FcTileOffset: begin
        loaded.tile_x = data[RegCfgTileOffsetXLsb+:RegCfgTileOffsetXWidth];
        loaded.tile_y = data[RegCfgTileOffsetYLsb+:RegCfgTileOffsetYWidth];
      end
      FcPrecinct0: loaded.precincts[3:0] = data;
      FcPrecinct1: loaded.precincts[MaxLevels:4] = data[15:0];
      default: ;
    endcase
    return loaded;
  endfunction

endpackage
