module ntw_top
  import ntw_pkg::*;
#(
    parameter cfg_t Cfg = CfgLarge
) (
    input logic clk,
    input logic rst_n,

    // request ports
    input  logic [Cfg.num_ports-1:0] port_req_valid,
    output logic [Cfg.num_ports-1:0] port_req_ready,
    input  req_t [Cfg.num_ports-1:0] port_req,
    output logic [Cfg.num_ports-1:0] port_rsp_valid,
    input  logic [Cfg.num_ports-1:0] port_rsp_ready,
    output rsp_t [Cfg.num_ports-1:0] port_rsp,

    // host link
    output logic host_req_valid,
    input logic host_req_ready,
    output host_req_t host_req,
    output logic host_wb_valid,
    input logic host_wb_ready,
    output host_wb_t host_wb,
    input logic host_rsp_valid,
    output logic host_rsp_ready,
    input host_rsp_t host_rsp,
    input logic host_ack_valid,
    output logic host_ack_ready,
    input host_ack_t host_ack,
    input logic host_snp_valid,
    output logic host_snp_ready,
    input host_snp_t host_snp,
    output logic host_snp_rsp_valid,
    input logic host_snp_rsp_ready,
    output host_snp_rsp_t host_snp_rsp,

    // device memory AXI4 managers
    output logic [Cfg.num_axi-1:0] axi_aw_valid,
    input logic [Cfg.num_axi-1:0] axi_aw_ready,
    output axi_ax_t [Cfg.num_axi-1:0] axi_aw,
    output logic [Cfg.num_axi-1:0] axi_w_valid,
    input logic [Cfg.num_axi-1:0] axi_w_ready,
    output axi_w_t [Cfg.num_axi-1:0] axi_w,
    input logic [Cfg.num_axi-1:0] axi_b_valid,
    output logic [Cfg.num_axi-1:0] axi_b_ready,
    input axi_b_t [Cfg.num_axi-1:0] axi_b,
    output logic [Cfg.num_axi-1:0] axi_ar_valid,
    input logic [Cfg.num_axi-1:0] axi_ar_ready,
    output axi_ax_t [Cfg.num_axi-1:0] axi_ar,
    input logic [Cfg.num_axi-1:0] axi_r_valid,
    output logic [Cfg.num_axi-1:0] axi_r_ready,
    input axi_r_t [Cfg.num_axi-1:0] axi_r,

    // control
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,
    output logic irq
);

  localparam int unsigned Ports = Cfg.num_ports;
  localparam int unsigned Banks = Cfg.num_banks;
  localparam int unsigned Managers = Cfg.num_axi;
  localparam int unsigned GroupBanks = Banks / Managers;
  localparam int unsigned GroupSizeWidth = 4;

  // internal reset, released on the clock, one copy per unit instance
  localparam int unsigned ResetCtrl = 0;
  localparam int unsigned ResetRouter = 1;
  localparam int unsigned ResetHost = 2;
  localparam int unsigned ResetBias = 3;
  localparam int unsigned ResetPort = 4;
  localparam int unsigned ResetBank = ResetPort + Ports;
  localparam int unsigned ResetDevmem = ResetBank + Banks;
  localparam int unsigned ResetCopies = ResetDevmem + Managers;

  logic [ResetCopies-1:0] rst_n_unit;

  ntw_rst_sync #(
      .Copies(ResetCopies)
  ) u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(rst_n_unit)
  );

  // control
  logic ctrl_port_enable;
  logic [LineAddrWidth-1:0] ctrl_devmem_base;
  logic [LineAddrWidth-1:0] ctrl_devmem_limit;
  logic [AddrWidth-1:0] ctrl_bias_table_base;
  logic [Banks-1:0] ctrl_bank_range_valid;
  logic [Banks-1:0] bank_ctrl_range_ready;
  range_op_t ctrl_bank_range;
  logic [Banks-1:0] bank_ctrl_range_done;
  logic [Banks-1:0] bank_ctrl_sweep_done;
  logic ctrl_bias_cmd_valid;
  logic bias_ctrl_cmd_ready;
  logic [PageAddrWidth-1:0] ctrl_bias_cmd_page;
  logic ctrl_bias_cmd_to_device;
  logic bias_ctrl_busy;
  logic bias_ctrl_done;
  logic bias_ctrl_aborted;
  logic bias_ctrl_event_flip;
  logic bias_ctrl_event_flip_abort;
  bank_events_t [Banks-1:0] bank_ctrl_events;
  logic [Banks-1:0] bank_ctrl_err_valid;
  err_rec_t [Banks-1:0] bank_ctrl_err;
  logic [Banks-1:0] bank_ctrl_tag_err_valid;
  err_rec_t [Banks-1:0] bank_ctrl_tag_err;
  logic host_ctrl_err_valid;
  err_rec_t host_ctrl_err;
  logic host_ctrl_event_message;
  logic host_ctrl_event_snoop;
  logic [Managers-1:0] mem_ctrl_err_valid;
  err_rec_t [Managers-1:0] mem_ctrl_err;

  // ports and router
  logic [Ports-1:0] port_router_valid;
  logic [Ports-1:0] router_port_ready;
  req_t [Ports-1:0] port_router_req;
  logic [Ports-1:0][BankIdWidth-1:0] port_router_bank;
  logic [Ports-1:0] router_ctrl_read;
  logic [Ports-1:0] router_ctrl_write;
  logic [Ports-1:0] router_ctrl_atomic;
  logic [Ports-1:0][GroupSizeWidth-1:0] router_ctrl_group_size;
  logic [Banks-1:0] router_bank_valid;
  bank_entry_t [Banks-1:0] router_bank_entry;
  logic [Banks-1:0] bank_router_pop;

  // response lanes, by bank and by port
  logic [Banks-1:0][Ports-1:0] bank_port_rsp_valid;
  logic [Banks-1:0][Ports-1:0] port_bank_rsp_ready;
  lane_rsp_t [Banks-1:0][Ports-1:0] bank_port_rsp;
  logic [Ports-1:0][Banks-1:0] lane_port_rsp_valid;
  logic [Ports-1:0][Banks-1:0] port_lane_rsp_ready;
  lane_rsp_t [Ports-1:0][Banks-1:0] lane_port_rsp;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_lane_bank
    for (genvar port = 0; port < Ports; port++) begin : g_lane_port
      assign lane_port_rsp_valid[port][bank] = bank_port_rsp_valid[bank][port];
      assign lane_port_rsp[port][bank] = bank_port_rsp[bank][port];
      assign port_bank_rsp_ready[bank][port] = port_lane_rsp_ready[port][bank];
    end
  end

  // host agent
  logic [Banks-1:0] bank_host_req_valid;
  logic [Banks-1:0] host_bank_req_ready;
  host_req_t [Banks-1:0] bank_host_req;
  logic [Banks-1:0] bank_host_wb_valid;
  logic [Banks-1:0] host_bank_wb_ready;
  host_wb_t [Banks-1:0] bank_host_wb;
  logic [Banks-1:0] host_bank_rsp_valid;
  host_rsp_t [Banks-1:0] host_bank_rsp;
  logic [Banks-1:0] host_bank_ack_valid;
  logic [Banks-1:0][EvictIdWidth-1:0] host_bank_ack_entry;
  logic [Banks-1:0] host_bank_snp_valid;
  logic [Banks-1:0] bank_host_snp_ready;
  host_snp_t [Banks-1:0] host_bank_snp;
  logic [Banks-1:0] bank_host_snp_rsp_valid;
  logic [Banks-1:0] host_bank_snp_rsp_ready;
  host_snp_rsp_t [Banks-1:0] bank_host_snp_rsp;
  logic host_bias_req_valid;
  logic bias_host_req_ready;
  logic [PageAddrWidth-1:0] host_bias_req_page;
  logic [SnoopIdWidth-1:0] host_bias_req_id;
  logic bias_host_rsp_valid;
  logic bias_host_rsp_device;
  logic [SnoopIdWidth-1:0] bias_host_rsp_id;
  logic [PageAddrWidth-1:0] bias_host_hold_page;
  logic host_bias_page_busy;
  logic [SnoopIdWidth:0] bias_host_record_free;
  logic [SnoopIdWidth:0] host_bias_record_claim;

  // device memory
  logic [Banks-1:0] bank_mem_rd_valid;
  logic [Banks-1:0] mem_bank_rd_ready;
  mem_rd_req_t [Banks-1:0] bank_mem_rd;
  logic [Banks-1:0] mem_bank_rd_valid;
  mem_rd_rsp_t [Banks-1:0] mem_bank_rd;
  logic [Banks-1:0] bank_mem_wr_valid;
  logic [Banks-1:0] mem_bank_wr_ready;
  mem_wr_req_t [Banks-1:0] bank_mem_wr;
  logic [Banks-1:0] mem_bank_wr_rsp_valid;
  mem_wr_rsp_t [Banks-1:0] mem_bank_wr_rsp;
  logic bias_mem_rd_valid;
  logic mem_bias_rd_ready;
  mem_rd_req_t bias_mem_rd;
  logic mem_bias_rd_valid;
  mem_rd_rsp_t mem_bias_rd;
  logic bias_mem_wr_valid;
  logic mem_bias_wr_ready;
  mem_wr_req_t bias_mem_wr;
  logic mem_bias_wr_rsp_valid;
  mem_wr_rsp_t mem_bias_wr_rsp;

  // bias tracker
  logic [Banks-1:0] bank_bias_req_valid;
  logic [Banks-1:0] bias_bank_req_ready;
  bias_req_t [Banks-1:0] bank_bias_req;
  logic [Banks-1:0] bias_bank_rsp_valid;
  bias_rsp_t [Banks-1:0] bias_bank_rsp;
  logic [Banks-1:0] bias_bank_op_valid;
  logic [Banks-1:0] bank_bias_op_ready;
  line_op_t [Banks-1:0] bias_bank_op;
  logic [Banks-1:0] bank_bias_op_done_valid;
  logic [Banks-1:0] bank_bias_op_done_owned;
  logic [Banks-1:0] bank_bias_op_done_acquire;
  logic bias_bank_flip_protect;
  logic bias_bank_flip_frozen;
  logic bias_bank_flip_committed;
  logic bias_bank_flip_abort;
  logic [PageAddrWidth-1:0] bias_bank_flip_page;
  logic [Banks-1:0] bank_bias_flip_lost;

  ntw_ctrl #(
      .Cfg(Cfg)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n_unit[ResetCtrl]),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .irq(irq),
      .bank_ctrl_sweep_done(bank_ctrl_sweep_done),
      .ctrl_port_enable(ctrl_port_enable),
      .ctrl_devmem_base(ctrl_devmem_base),
      .ctrl_devmem_limit(ctrl_devmem_limit),
      .ctrl_bias_table_base(ctrl_bias_table_base),
      .ctrl_bank_range_valid(ctrl_bank_range_valid),
      .bank_ctrl_range_ready(bank_ctrl_range_ready),
      .ctrl_bank_range(ctrl_bank_range),
      .bank_ctrl_range_done(bank_ctrl_range_done),
      .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
      .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
      .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
      .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
      .bias_ctrl_busy(bias_ctrl_busy),
      .bias_ctrl_done(bias_ctrl_done),
      .bias_ctrl_aborted(bias_ctrl_aborted),
      .bias_ctrl_event_flip(bias_ctrl_event_flip),
      .bias_ctrl_event_flip_abort(bias_ctrl_event_flip_abort),
      .router_ctrl_read(router_ctrl_read),
      .router_ctrl_write(router_ctrl_write),
      .router_ctrl_atomic(router_ctrl_atomic),
      .router_ctrl_group_size(router_ctrl_group_size),
      .bank_ctrl_events(bank_ctrl_events),
      .bank_ctrl_err_valid(bank_ctrl_err_valid),
      .bank_ctrl_err(bank_ctrl_err),
      .bank_ctrl_tag_err_valid(bank_ctrl_tag_err_valid),
      .bank_ctrl_tag_err(bank_ctrl_tag_err),
      .host_ctrl_err_valid(host_ctrl_err_valid),
      .host_ctrl_err(host_ctrl_err),
      .host_ctrl_event_message(host_ctrl_event_message),
      .host_ctrl_event_snoop(host_ctrl_event_snoop),
      .mem_ctrl_err_valid(mem_ctrl_err_valid),
      .mem_ctrl_err(mem_ctrl_err)
  );

  // request ports
  for (genvar port = 0; port < Ports; port++) begin : g_port
    ntw_req_port #(
        .Cfg(Cfg),
        .PortId(port)
    ) u_req_port (
        .clk(clk),
        .rst_n(rst_n_unit[ResetPort+port]),
        .ctrl_port_enable(ctrl_port_enable),
        .port_req_valid(port_req_valid[port]),
        .port_req_ready(port_req_ready[port]),
        .port_req(port_req[port]),
        .port_rsp_valid(port_rsp_valid[port]),
        .port_rsp_ready(port_rsp_ready[port]),
        .port_rsp(port_rsp[port]),
        .port_router_valid(port_router_valid[port]),
        .router_port_ready(router_port_ready[port]),
        .port_router_req(port_router_req[port]),
        .port_router_bank(port_router_bank[port]),
        .bank_port_rsp_valid(lane_port_rsp_valid[port]),
        .port_bank_rsp_ready(port_lane_rsp_ready[port]),
        .bank_port_rsp(lane_port_rsp[port])
    );
  end

  ntw_bank_router #(
      .Cfg(Cfg)
  ) u_router (
      .clk(clk),
      .rst_n(rst_n_unit[ResetRouter]),
      .port_router_valid(port_router_valid),
      .router_port_ready(router_port_ready),
      .port_router_req(port_router_req),
      .port_router_bank(port_router_bank),
      .router_bank_valid(router_bank_valid),
      .router_bank_entry(router_bank_entry),
      .bank_router_pop(bank_router_pop),
      .router_ctrl_read(router_ctrl_read),
      .router_ctrl_write(router_ctrl_write),
      .router_ctrl_atomic(router_ctrl_atomic),
      .router_ctrl_group_size(router_ctrl_group_size)
  );

  // banks
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    ntw_bank #(
        .Cfg(Cfg)
    ) u_bank (
        .clk(clk),
        .rst_n(rst_n_unit[ResetBank+bank]),
        .top_bank_id(BankIdWidth'(bank)),
        .bank_ctrl_sweep_done(bank_ctrl_sweep_done[bank]),
        .ctrl_bank_devmem_base(ctrl_devmem_base),
        .ctrl_bank_devmem_limit(ctrl_devmem_limit),
        .router_bank_valid(router_bank_valid[bank]),
        .router_bank_entry(router_bank_entry[bank]),
        .bank_router_pop(bank_router_pop[bank]),
        .bank_port_rsp_valid(bank_port_rsp_valid[bank]),
        .port_bank_rsp_ready(port_bank_rsp_ready[bank]),
        .bank_port_rsp(bank_port_rsp[bank]),
        .bank_host_req_valid(bank_host_req_valid[bank]),
        .host_bank_req_ready(host_bank_req_ready[bank]),
        .bank_host_req(bank_host_req[bank]),
        .bank_host_wb_valid(bank_host_wb_valid[bank]),
        .host_bank_wb_ready(host_bank_wb_ready[bank]),
        .bank_host_wb(bank_host_wb[bank]),
        .host_bank_rsp_valid(host_bank_rsp_valid[bank]),
        .host_bank_rsp(host_bank_rsp[bank]),
        .host_bank_ack_valid(host_bank_ack_valid[bank]),
        .host_bank_ack_entry(host_bank_ack_entry[bank]),
        .host_bank_snp_valid(host_bank_snp_valid[bank]),
        .bank_host_snp_ready(bank_host_snp_ready[bank]),
        .host_bank_snp(host_bank_snp[bank]),
        .bank_host_snp_rsp_valid(bank_host_snp_rsp_valid[bank]),
        .host_bank_snp_rsp_ready(host_bank_snp_rsp_ready[bank]),
        .bank_host_snp_rsp(bank_host_snp_rsp[bank]),
        .bank_mem_rd_valid(bank_mem_rd_valid[bank]),
        .mem_bank_rd_ready(mem_bank_rd_ready[bank]),
        .bank_mem_rd(bank_mem_rd[bank]),
        .mem_bank_rd_valid(mem_bank_rd_valid[bank]),
        .mem_bank_rd(mem_bank_rd[bank]),
        .bank_mem_wr_valid(bank_mem_wr_valid[bank]),
        .mem_bank_wr_ready(mem_bank_wr_ready[bank]),
        .bank_mem_wr(bank_mem_wr[bank]),
        .mem_bank_wr_rsp_valid(mem_bank_wr_rsp_valid[bank]),
        .mem_bank_wr_rsp(mem_bank_wr_rsp[bank]),
        .bank_bias_req_valid(bank_bias_req_valid[bank]),
        .bias_bank_req_ready(bias_bank_req_ready[bank]),
        .bank_bias_req(bank_bias_req[bank]),
        .bias_bank_rsp_valid(bias_bank_rsp_valid[bank]),
        .bias_bank_rsp(bias_bank_rsp[bank]),
        .bias_bank_op_valid(bias_bank_op_valid[bank]),
        .bank_bias_op_ready(bank_bias_op_ready[bank]),
        .bias_bank_op(bias_bank_op[bank]),
        .bank_bias_op_done_valid(bank_bias_op_done_valid[bank]),
        .bank_bias_op_done_owned(bank_bias_op_done_owned[bank]),
        .bank_bias_op_done_acquire(bank_bias_op_done_acquire[bank]),
        .bias_bank_flip_protect(bias_bank_flip_protect),
        .bias_bank_flip_frozen(bias_bank_flip_frozen),
        .bias_bank_flip_committed(bias_bank_flip_committed),
        .bias_bank_flip_abort(bias_bank_flip_abort),
        .bias_bank_flip_page(bias_bank_flip_page),
        .bank_bias_flip_lost(bank_bias_flip_lost[bank]),
        .ctrl_bank_range_valid(ctrl_bank_range_valid[bank]),
        .bank_ctrl_range_ready(bank_ctrl_range_ready[bank]),
        .ctrl_bank_range(ctrl_bank_range),
        .bank_ctrl_range_done(bank_ctrl_range_done[bank]),
        .bank_ctrl_events(bank_ctrl_events[bank]),
        .bank_ctrl_err_valid(bank_ctrl_err_valid[bank]),
        .bank_ctrl_err(bank_ctrl_err[bank]),
        .bank_ctrl_tag_err_valid(bank_ctrl_tag_err_valid[bank]),
        .bank_ctrl_tag_err(bank_ctrl_tag_err[bank])
    );
  end

  // device memory managers; manager 0 also carries the bias table
  for (genvar manager = 0; manager < Managers; manager++) begin : g_manager
    localparam int unsigned FirstBank = manager * GroupBanks;

    logic bias_rd_valid;
    mem_rd_req_t bias_rd;
    logic bias_wr_valid;
    mem_wr_req_t bias_wr;

    // the bias side of managers other than 0 is left open
    /* verilator lint_off UNUSEDSIGNAL */
    logic bias_rd_ready;
    logic bias_rd_rsp_valid;
    mem_rd_rsp_t bias_rd_rsp;
    logic bias_wr_ready;
    logic bias_wr_rsp_valid;
    mem_wr_rsp_t bias_wr_rsp;
    /* verilator lint_on UNUSEDSIGNAL */

    if (manager == 0) begin : g_bias
      assign bias_rd_valid = bias_mem_rd_valid;
      assign bias_rd = bias_mem_rd;
      assign bias_wr_valid = bias_mem_wr_valid;
      assign bias_wr = bias_mem_wr;
      assign mem_bias_rd_ready = bias_rd_ready;
      assign mem_bias_rd_valid = bias_rd_rsp_valid;
      assign mem_bias_rd = bias_rd_rsp;
      assign mem_bias_wr_ready = bias_wr_ready;
      assign mem_bias_wr_rsp_valid = bias_wr_rsp_valid;
      assign mem_bias_wr_rsp = bias_wr_rsp;
    end else begin : g_no_bias
      assign bias_rd_valid = 1'b0;
      assign bias_rd = '0;
      assign bias_wr_valid = 1'b0;
      assign bias_wr = '0;
    end

    ntw_devmem_port #(
        .Cfg(Cfg),
        .ManagerId(manager)
    ) u_devmem_port (
        .clk(clk),
        .rst_n(rst_n_unit[ResetDevmem+manager]),
        .bank_mem_rd_valid(bank_mem_rd_valid[FirstBank+:GroupBanks]),
        .mem_bank_rd_ready(mem_bank_rd_ready[FirstBank+:GroupBanks]),
        .bank_mem_rd(bank_mem_rd[FirstBank+:GroupBanks]),
        .mem_bank_rd_valid(mem_bank_rd_valid[FirstBank+:GroupBanks]),
        .mem_bank_rd(mem_bank_rd[FirstBank+:GroupBanks]),
        .bank_mem_wr_valid(bank_mem_wr_valid[FirstBank+:GroupBanks]),
        .mem_bank_wr_ready(mem_bank_wr_ready[FirstBank+:GroupBanks]),
        .bank_mem_wr(bank_mem_wr[FirstBank+:GroupBanks]),
        .mem_bank_wr_rsp_valid(mem_bank_wr_rsp_valid[FirstBank+:GroupBanks]),
        .mem_bank_wr_rsp(mem_bank_wr_rsp[FirstBank+:GroupBanks]),
        .bias_mem_rd_valid(bias_rd_valid),
        .mem_bias_rd_ready(bias_rd_ready),
        .bias_mem_rd(bias_rd),
        .mem_bias_rd_valid(bias_rd_rsp_valid),
        .mem_bias_rd(bias_rd_rsp),
        .bias_mem_wr_valid(bias_wr_valid),
        .mem_bias_wr_ready(bias_wr_ready),
        .bias_mem_wr(bias_wr),
        .mem_bias_wr_rsp_valid(bias_wr_rsp_valid),
        .mem_bias_wr_rsp(bias_wr_rsp),
        .mem_ctrl_err_valid(mem_ctrl_err_valid[manager]),
        .mem_ctrl_err(mem_ctrl_err[manager]),
        .axi_aw_valid(axi_aw_valid[manager]),
        .axi_aw_ready(axi_aw_ready[manager]),
        .axi_aw(axi_aw[manager]),
        .axi_w_valid(axi_w_valid[manager]),
        .axi_w_ready(axi_w_ready[manager]),
        .axi_w(axi_w[manager]),
        .axi_b_valid(axi_b_valid[manager]),
        .axi_b_ready(axi_b_ready[manager]),
        .axi_b(axi_b[manager]),
        .axi_ar_valid(axi_ar_valid[manager]),
        .axi_ar_ready(axi_ar_ready[manager]),
        .axi_ar(axi_ar[manager]),
        .axi_r_valid(axi_r_valid[manager]),
        .axi_r_ready(axi_r_ready[manager]),
        .axi_r(axi_r[manager])
    );
  end

  ntw_host_agent #(
      .Cfg(Cfg)
  ) u_host_agent (
      .clk(clk),
      .rst_n(rst_n_unit[ResetHost]),
      .ctrl_host_enable(ctrl_port_enable),
      .ctrl_host_devmem_base(ctrl_devmem_base),
      .ctrl_host_devmem_limit(ctrl_devmem_limit),
      .host_req_valid(host_req_valid),
      .host_req_ready(host_req_ready),
      .host_req(host_req),
      .host_wb_valid(host_wb_valid),
      .host_wb_ready(host_wb_ready),
      .host_wb(host_wb),
      .host_rsp_valid(host_rsp_valid),
      .host_rsp_ready(host_rsp_ready),
      .host_rsp(host_rsp),
      .host_ack_valid(host_ack_valid),
      .host_ack_ready(host_ack_ready),
      .host_ack(host_ack),
      .host_snp_valid(host_snp_valid),
      .host_snp_ready(host_snp_ready),
      .host_snp(host_snp),
      .host_snp_rsp_valid(host_snp_rsp_valid),
      .host_snp_rsp_ready(host_snp_rsp_ready),
      .host_snp_rsp(host_snp_rsp),
      .bank_host_req_valid(bank_host_req_valid),
      .host_bank_req_ready(host_bank_req_ready),
      .bank_host_req(bank_host_req),
      .bank_host_wb_valid(bank_host_wb_valid),
      .host_bank_wb_ready(host_bank_wb_ready),
      .bank_host_wb(bank_host_wb),
      .host_bank_rsp_valid(host_bank_rsp_valid),
      .host_bank_rsp(host_bank_rsp),
      .host_bank_ack_valid(host_bank_ack_valid),
      .host_bank_ack_entry(host_bank_ack_entry),
      .host_bank_snp_valid(host_bank_snp_valid),
      .bank_host_snp_ready(bank_host_snp_ready),
      .host_bank_snp(host_bank_snp),
      .bank_host_snp_rsp_valid(bank_host_snp_rsp_valid),
      .host_bank_snp_rsp_ready(host_bank_snp_rsp_ready),
      .bank_host_snp_rsp(bank_host_snp_rsp),
      .host_bias_req_valid(host_bias_req_valid),
      .bias_host_req_ready(bias_host_req_ready),
      .host_bias_req_page(host_bias_req_page),
      .host_bias_req_id(host_bias_req_id),
      .bias_host_rsp_valid(bias_host_rsp_valid),
      .bias_host_rsp_device(bias_host_rsp_device),
      .bias_host_rsp_id(bias_host_rsp_id),
      .bias_host_hold_page(bias_host_hold_page),
      .host_bias_page_busy(host_bias_page_busy),
      .bias_host_record_free(bias_host_record_free),
      .host_bias_record_claim(host_bias_record_claim),
      .host_ctrl_err_valid(host_ctrl_err_valid),
      .host_ctrl_err(host_ctrl_err),
      .host_ctrl_event_message(host_ctrl_event_message),
      .host_ctrl_event_snoop(host_ctrl_event_snoop)
  );

  ntw_bias_tracker #(
      .Cfg(Cfg)
  ) u_bias_tracker (
      .clk(clk),
      .rst_n(rst_n_unit[ResetBias]),
      .ctrl_bias_table_base(ctrl_bias_table_base),
      .ctrl_bias_devmem_base(ctrl_devmem_base),
      .bank_bias_req_valid(bank_bias_req_valid),
      .bias_bank_req_ready(bias_bank_req_ready),
      .bank_bias_req(bank_bias_req),
      .bias_bank_rsp_valid(bias_bank_rsp_valid),
      .bias_bank_rsp(bias_bank_rsp),
      .bias_bank_op_valid(bias_bank_op_valid),
      .bank_bias_op_ready(bank_bias_op_ready),
      .bias_bank_op(bias_bank_op),
      .bank_bias_op_done_valid(bank_bias_op_done_valid),
      .bank_bias_op_done_owned(bank_bias_op_done_owned),
      .bank_bias_op_done_acquire(bank_bias_op_done_acquire),
      .bias_bank_flip_protect(bias_bank_flip_protect),
      .bias_bank_flip_frozen(bias_bank_flip_frozen),
      .bias_bank_flip_committed(bias_bank_flip_committed),
      .bias_bank_flip_abort(bias_bank_flip_abort),
      .bias_bank_flip_page(bias_bank_flip_page),
      .bank_bias_flip_lost(bank_bias_flip_lost),
      .host_bias_req_valid(host_bias_req_valid),
      .bias_host_req_ready(bias_host_req_ready),
      .host_bias_req_page(host_bias_req_page),
      .host_bias_req_id(host_bias_req_id),
      .bias_host_rsp_valid(bias_host_rsp_valid),
      .bias_host_rsp_device(bias_host_rsp_device),
      .bias_host_rsp_id(bias_host_rsp_id),
      .bias_host_hold_page(bias_host_hold_page),
      .host_bias_page_busy(host_bias_page_busy),
      .bias_host_record_free(bias_host_record_free),
      .host_bias_record_claim(host_bias_record_claim),
      .ctrl_bias_cmd_valid(ctrl_bias_cmd_valid),
      .bias_ctrl_cmd_ready(bias_ctrl_cmd_ready),
      .ctrl_bias_cmd_page(ctrl_bias_cmd_page),
      .ctrl_bias_cmd_to_device(ctrl_bias_cmd_to_device),
      .bias_ctrl_busy(bias_ctrl_busy),
      .bias_ctrl_done(bias_ctrl_done),
      .bias_ctrl_aborted(bias_ctrl_aborted),
      .bias_ctrl_event_flip(bias_ctrl_event_flip),
      .bias_ctrl_event_flip_abort(bias_ctrl_event_flip_abort),
      .bias_mem_rd_valid(bias_mem_rd_valid),
      .mem_bias_rd_ready(mem_bias_rd_ready),
      .bias_mem_rd(bias_mem_rd),
      .mem_bias_rd_valid(mem_bias_rd_valid),
      .mem_bias_rd(mem_bias_rd),
      .bias_mem_wr_valid(bias_mem_wr_valid),
      .mem_bias_wr_ready(mem_bias_wr_ready),
      .bias_mem_wr(bias_mem_wr),
      .mem_bias_wr_rsp_valid(mem_bias_wr_rsp_valid),
      .mem_bias_wr_rsp(mem_bias_wr_rsp)
  );

endmodule
