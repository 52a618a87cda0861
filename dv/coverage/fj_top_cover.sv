// Cover points of the test plan at the top level, bound into fj_top in coverage builds
module fj_top_cover
  import fj_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       s_axil_awvalid,
    input logic       s_axil_arvalid,
    input logic       s_axil_bvalid,
    input logic [1:0] s_axil_bresp,

    input logic       m_axi_arvalid,
    input logic       m_axi_arready,
    input logic       m_axi_awvalid,
    input logic       m_axi_awready,
    input logic       m_axi_wvalid,
    input logic       m_axi_wready,
    input logic       m_axi_rvalid,
    input logic [1:0] m_axi_rresp,
    input logic       m_axi_bvalid,
    input logic [1:0] m_axi_bresp,

    input logic      tile_fire,
    input tile_cmd_t tile,

    input logic        fill_start_valid,
    input block_info_t fill_start,

    input logic         block_fire,
    input block_ready_t block,

    input logic [NumCoders-1:0] job_ready,

    input logic            completion_fire,
    input completion_t     completion,
    input logic            decision_fire,
    input frame_decision_t decision,
    input logic            chunk_fire,
    input out_chunk_t      chunk,
    input logic            ring_drop
);

  localparam int unsigned FullBlock = 64;
  localparam int unsigned SmallBlock = 32;

  // Last configuration per channel
  logic    [NumChannels-1:0]             seen_q;
  filter_e [NumChannels-1:0]             filter_q;
  logic    [NumChannels-1:0][LevelW-1:0] levels_q;
  logic    [NumChannels-1:0]             active_q;
  logic                                  config_changed;
  logic                                  others_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_q   <= '0;
      active_q <= '0;
    end else begin
      if (tile_fire && tile.first_tile) begin
        seen_q[tile.channel]   <= 1'b1;
        filter_q[tile.channel] <= tile.cfg.filter;
        levels_q[tile.channel] <= tile.cfg.levels;
        active_q[tile.channel] <= 1'b1;
      end
      if (completion_fire) active_q[completion.channel] <= 1'b0;
    end
  end

  assign config_changed = tile_fire && tile.first_tile && seen_q[tile.channel] &&
      (filter_q[tile.channel] != tile.cfg.filter || levels_q[tile.channel] != tile.cfg.levels);
  assign others_active = (active_q & ~(NumChannels'(1) << tile.channel)) != '0;

  // Resets and the first cycle after them
  c_reset_in_traffic :
  cover property (@(posedge clk) rst_n && (m_axi_arvalid || m_axi_awvalid || m_axi_rvalid) ##1 !rst_n);
  c_access_first_cycle :
  cover property (@(posedge clk) !rst_n ##1 rst_n && (s_axil_awvalid || s_axil_arvalid));

  // Register errors, DRAM errors and backpressure
  c_register_slverr :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && s_axil_bresp == 2'b10);
  c_read_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rresp[1]);
  c_write_error :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid && m_axi_bresp[1]);
  c_ar_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  c_aw_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);
  c_w_stall :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);

  // Formats, filters, levels and block sizes of admitted tiles
  c_filter_53 :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.filter == FILTER_53);
  c_filter_97 :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.filter == FILTER_97);
  c_levels_0 :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.levels == '0);
  c_levels_5 :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.levels == LevelW'(5));
  c_format_mono :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.format == FORMAT_MONO);
  c_format_422 :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.format == FORMAT_YUV422);
  c_mct_rct :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.mct == MCT_RCT);
  c_mct_ict :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.mct == MCT_ICT);
  c_block_32 :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.cfg.block_32);
  c_odd_origin :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && (tile.x0[0] || tile.y0[0]));
  c_last_channel :
  cover property (@(posedge clk) disable iff (!rst_n) tile_fire && tile.channel == channel_t'(NumChannels - 1));

  // One channel's filter or level count changed between frames while another channel runs
  c_config_change :
  cover property (@(posedge clk) disable iff (!rst_n) config_changed && others_active);

  // Partial code-blocks, all-zero blocks and blocks of every plane
  c_partial_block :
  cover property (@(posedge clk) disable iff (!rst_n) fill_start_valid &&
      fill_start.width != BlockDimW'(FullBlock) && fill_start.width != BlockDimW'(SmallBlock));
  c_zero_block :
  cover property (@(posedge clk) disable iff (!rst_n) block_fire && block.num_planes == '0);
  c_full_planes_block :
  cover property (@(posedge clk) disable iff (!rst_n) block_fire && block.num_planes == PlaneW'(MaxPlanes));
  c_several_jobs :
  cover property (@(posedge clk) disable iff (!rst_n) block_fire && block.job_count > JobW'(1));
  c_four_layers :
  cover property (@(posedge clk) disable iff (!rst_n) block_fire && block.layer_passes[MaxLayers-1] != '0);

  // Every coder holding as many jobs as it takes
  c_coders_full :
  cover property (@(posedge clk) disable iff (!rst_n) job_ready == '0);

  // Frame outcomes
  c_status_ok :
  cover property (@(posedge clk) disable iff (!rst_n) completion_fire && completion.status == STATUS_OK);
  c_status_config :
  cover property (@(posedge clk) disable iff (!rst_n) completion_fire && completion.status == STATUS_CONFIG);
  c_status_budget :
  cover property (@(posedge clk) disable iff (!rst_n) completion_fire && completion.status == STATUS_BUDGET);
  c_status_axi :
  cover property (@(posedge clk) disable iff (!rst_n) completion_fire && completion.status == STATUS_AXI);
  c_status_ring :
  cover property (@(posedge clk) disable iff (!rst_n) completion_fire && completion.status == STATUS_RING);
  c_ring_drop :
  cover property (@(posedge clk) disable iff (!rst_n) ring_drop);
  c_clip :
  cover property (@(posedge clk) disable iff (!rst_n) decision_fire && decision.clip);
  c_tile_parts :
  cover property (@(posedge clk) disable iff (!rst_n) chunk_fire && chunk.chunk == CHUNK_PART_START);

endmodule

bind fj_top fj_top_cover u_top_cover (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bresp(s_axil_bresp),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wvalid(m_axi_wvalid),
    .m_axi_wready(m_axi_wready),
    .m_axi_rvalid(m_axi_rvalid),
    .m_axi_rresp(m_axi_rresp),
    .m_axi_bvalid(m_axi_bvalid),
    .m_axi_bresp(m_axi_bresp),
    .tile_fire(admitted_tile.valid && admitted_tile.ready),
    .tile(admitted_tile.data),
    .fill_start_valid(fill_start[0].valid || fill_start[1].valid),
    .fill_start(fill_start[0].valid ? fill_start[0].data : fill_start[1].data),
    .block_fire(block_ready.valid && block_ready.ready),
    .block(block_ready.data),
    .job_ready({
      job[5].ready, job[4].ready, job[3].ready, job[2].ready, job[1].ready, job[0].ready
    }),
    .completion_fire ((completion[0].valid && completion[0].ready) ||
                      (completion[1].valid && completion[1].ready)),
    .completion(completion[0].valid ? completion[0].data : completion[1].data),
    .decision_fire(frame_decided.valid && frame_decided.ready),
    .decision(frame_decided.data),
    .chunk_fire(out_chunk.valid && out_chunk.ready),
    .chunk(out_chunk.data),
    .ring_drop(ring_drop.valid)
);
