// AXI4 channel bundle between units and the top's flat ports
interface kt_axi_if #(
    parameter int ADDR_WIDTH = 41,
    parameter int DATA_WIDTH = 128,
    parameter int ID_WIDTH   = 4,
    parameter int USER_WIDTH = 8
);
  localparam int STRB_WIDTH = DATA_WIDTH / 8;

  logic [ID_WIDTH-1:0] aw_id;
  logic [ADDR_WIDTH-1:0] aw_addr;
  logic [7:0] aw_len;
  logic [2:0] aw_size;
  logic [1:0] aw_burst;
  logic aw_lock;
  logic [3:0] aw_cache;
  logic [2:0] aw_prot;
  logic [3:0] aw_qos;
  logic [USER_WIDTH-1:0] aw_user;
  logic aw_valid;
  logic aw_ready;

  logic [DATA_WIDTH-1:0] w_data;
  logic [STRB_WIDTH-1:0] w_strb;
  logic w_last;
  logic w_valid;
  logic w_ready;

  logic [ID_WIDTH-1:0] b_id;
  logic [1:0] b_resp;
  logic b_valid;
  logic b_ready;

  logic [ID_WIDTH-1:0] ar_id;
  logic [ADDR_WIDTH-1:0] ar_addr;
  logic [7:0] ar_len;
  logic [2:0] ar_size;
  logic [1:0] ar_burst;
  logic ar_lock;
  logic [3:0] ar_cache;
  logic [2:0] ar_prot;
  logic [3:0] ar_qos;
  logic [USER_WIDTH-1:0] ar_user;
  logic ar_valid;
  logic ar_ready;

  logic [ID_WIDTH-1:0] r_id;
  logic [DATA_WIDTH-1:0] r_data;
  logic [1:0] r_resp;
  logic r_last;
  logic r_valid;
  logic r_ready;

  modport master(
      output aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      output aw_user, aw_valid,
      input aw_ready,
      output w_data, w_strb, w_last, w_valid,
      input w_ready,
      input b_id, b_resp, b_valid,
      output b_ready,
      output ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      output ar_user, ar_valid,
      input ar_ready,
      input r_id, r_data, r_resp, r_last, r_valid,
      output r_ready
  );

  modport slave(
      input aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      input aw_user, aw_valid,
      output aw_ready,
      input w_data, w_strb, w_last, w_valid,
      output w_ready,
      output b_id, b_resp, b_valid,
      input b_ready,
      input ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      input ar_user, ar_valid,
      output ar_ready,
      output r_id, r_data, r_resp, r_last, r_valid,
      input r_ready
  );

  // Read half only (walker side of the table port)
  modport read_master(
      output ar_id, ar_addr, ar_len, ar_size, ar_burst, ar_lock, ar_cache, ar_prot, ar_qos,
      output ar_user, ar_valid,
      input ar_ready,
      input r_id, r_data, r_resp, r_last, r_valid,
      output r_ready
  );

  // Write half only (fault writer side of the table port)
  modport write_master(
      output aw_id, aw_addr, aw_len, aw_size, aw_burst, aw_lock, aw_cache, aw_prot, aw_qos,
      output aw_user, aw_valid,
      input aw_ready,
      output w_data, w_strb, w_last, w_valid,
      input w_ready,
      input b_id, b_resp, b_valid,
      output b_ready
  );
endinterface
