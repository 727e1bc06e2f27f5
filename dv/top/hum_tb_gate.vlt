`verilator_config
// What the gate-level run reaches over VPI: the harness alone, because public nets of the
// netlist would keep every one of them apart. The writes are those of hum_tb_top.vlt.
public_flat_rd -module "hum_tb_top" -var "*"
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
