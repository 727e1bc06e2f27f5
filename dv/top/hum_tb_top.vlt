`verilator_config
// What the top-level testbench reaches over VPI. It reads any signal of the design, and
// writes only the ports of the harness. The cocotb runner builds with --public-flat-rw,
// which lets VPI write every variable, so Verilator must assume that any of them can change
// between two evaluations and reevaluates all the combinational logic of the design at each
// of them, several times a cycle. Built with --no-public-flat-rw as well, this file keeps the
// same reads and the port writes, and that logic runs only when its inputs change. A
// generate block of a loop is then reached by its full name, getattr(scope, "g_port[0]"):
// scope.g_port is no longer an array that cocotb can index.
public_flat_rd -module "*" -var "*"
public_flat_rw -module "hum_tb_top" -var "clk"
public_flat_rw -module "hum_tb_top" -var "rst_n"
public_flat_rw -module "hum_tb_top" -var "s_rx_*"
public_flat_rw -module "hum_tb_top" -var "m_host*"
public_flat_rw -module "hum_tb_top" -var "rx_desc_*"
public_flat_rw -module "hum_tb_top" -var "pcie_cred_*"
public_flat_rw -module "hum_tb_top" -var "s_db_*"
public_flat_rw -module "hum_tb_top" -var "m_dbc_*"
public_flat_rw -module "hum_tb_top" -var "m_fetch_*"
public_flat_rw -module "hum_tb_top" -var "s_txd_*"
public_flat_rw -module "hum_tb_top" -var "m_port*"
public_flat_rw -module "hum_tb_top" -var "xoff_req"
public_flat_rw -module "hum_tb_top" -var "pause_rx"
public_flat_rw -module "hum_tb_top" -var "paddr"
public_flat_rw -module "hum_tb_top" -var "psel"
public_flat_rw -module "hum_tb_top" -var "penable"
public_flat_rw -module "hum_tb_top" -var "pwrite"
public_flat_rw -module "hum_tb_top" -var "pwdata"
public_flat_rw -module "hum_tb_top" -var "pstrb"
public_flat_rw -module "hum_tb_top" -var "pprot"
public_flat_rw -module "hum_tb_top" -var "prdata"
public_flat_rw -module "hum_tb_top" -var "pready"
public_flat_rw -module "hum_tb_top" -var "pslverr"
public_flat_rw -module "hum_tb_top" -var "irq"
