// wrrd5_req: one read request of a read-queue entry over its attempts: kind (port, scrub or
// RMW), reorder slot, the line it serves (RMW), the fault kind kept on retries and the retry
// counts of the read return path (decode retries and read-data valid retries).
class wrrd5_req;
  int unsigned id;
  bit [4:0]    qidx;
  rd_kind_e    kind;
  bit [1:0]    port;
  bit [5:0]    slot;
  line_addr_t  addr;
  wrrd5_wr     wr;          // the partial write an RMW read completes
  bit          persist;     // the first attempt's fault kind again on every retry
  int          fault_kind;  // -1: none
  int unsigned ecc_cnt;
  int unsigned verr_cnt;
  int unsigned attempts;
endclass
