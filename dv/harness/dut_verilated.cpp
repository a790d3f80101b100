#include <verilated.h>

#include <string>

#include "Vnfe_top.h"
#include "harness.h"

namespace {

uint64_t mask(unsigned width) { return width >= 64 ? ~0ull : ((1ull << width) - 1); }

template <typename T>
uint64_t get(const T &value, unsigned lsb, unsigned width) {
  return (uint64_t(value) >> lsb) & mask(width);
}

template <std::size_t N>
uint64_t get(const VlWide<N> &value, unsigned lsb, unsigned width) {
  uint64_t result = 0;
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lsb + done;
    unsigned take = std::min(32 - bit % 32, width - done);
    uint64_t chunk = (uint64_t(value[bit / 32]) >> (bit % 32)) & mask(take);
    result |= chunk << done;
    done += take;
  }
  return result;
}

template <typename T>
void put(T &value, unsigned lsb, unsigned width, uint64_t data) {
  uint64_t field_mask = mask(width) << lsb;
  value = T((uint64_t(value) & ~field_mask) | ((data << lsb) & field_mask));
}

template <std::size_t N>
void put(VlWide<N> &value, unsigned lsb, unsigned width, uint64_t data) {
  unsigned done = 0;
  while (done < width) {
    unsigned bit = lsb + done;
    unsigned take = std::min(32 - bit % 32, width - done);
    uint32_t field_mask = uint32_t(mask(take) << (bit % 32));
    uint32_t chunk = uint32_t(((data >> done) & mask(take)) << (bit % 32));
    value[bit / 32] = (value[bit / 32] & ~field_mask) | chunk;
    done += take;
  }
}

class VerilatedDut : public Dut {
 public:
  VerilatedDut(int argc, char **argv, uint32_t seed) {
    context_.reset(new VerilatedContext);
    context_->randReset(2);
    context_->randSeed(int(seed));
    context_->commandArgs(argc, argv);
    top_.reset(new Vnfe_top(context_.get(), "nfe_top"));
    top_->clk_i = 0;
  }

  void evaluate(Ports &p) override {
    Vnfe_top &t = *top_;
    t.clk_i = 0;
    t.rst_i = p.rst;
    t.enable_i = p.enable;
    t.boot_addr_i = p.boot_addr;
    t.satp_i = p.satp;
    t.priv_i = p.priv;
    for (unsigned i = 0; i < kPmpEntries; i++) {
      put(t.pmpcfg_i, 8 * i, 8, p.pmpcfg[i]);
      put(t.pmpaddr_i, 38 * i, 38, p.pmpaddr[i]);
    }
    t.uop_ready_i = p.uop_ready;

    t.redirect_valid_i = p.redirect_valid;
    t.redirect_cause_i = p.redirect_cause;
    t.redirect_ftq_idx_i = p.redirect_ftq_idx;
    t.redirect_offset_i = p.redirect_offset;
    t.redirect_target_i = p.redirect_target;
    t.redirect_kind_i = p.redirect_kind;
    t.redirect_taken_i = p.redirect_taken;
    t.redirect_rvc_i = p.redirect_rvc;
    t.redirect_br_target_i = p.redirect_br_target;
    t.sfence_vaddr_i = p.sfence_vaddr;
    t.sfence_asid_i = p.sfence_asid;
    t.sfence_rs1_zero_i = p.sfence_rs1_zero;
    t.sfence_rs2_zero_i = p.sfence_rs2_zero;

    uint64_t commit_valid = 0, commit_last = 0;
    for (unsigned i = 0; i < kSlots; i++) {
      commit_valid |= uint64_t(p.commit_valid[i]) << i;
      commit_last |= uint64_t(p.commit_last[i]) << i;
      put(t.commit_ftq_idx_i, 6 * i, 6, p.commit_ftq_idx[i]);
    }
    t.commit_valid_i = commit_valid;
    t.commit_last_i = commit_last;

    t.m_axi_arready_i = p.arready;
    t.m_axi_rvalid_i = p.rvalid;
    for (unsigned i = 0; i < 16; i++) put(t.m_axi_rdata_i, 8 * i, 8, p.rdata[i]);
    t.m_axi_rid_i = p.rid;
    t.m_axi_rresp_i = p.rresp;
    t.m_axi_rlast_i = p.rlast;

    t.tlb_req_ready_i = p.tlb_req_ready;
    t.tlb_resp_valid_i = p.tlb_resp_valid;
    t.tlb_resp_ppn_i = p.tlb_resp_ppn;
    t.tlb_resp_level_i = p.tlb_resp_level;
    t.tlb_resp_perm_i = p.tlb_resp_perm;
    t.tlb_resp_page_fault_i = p.tlb_resp_page_fault;
    t.tlb_resp_access_fault_i = p.tlb_resp_access_fault;

    t.eval();

    for (unsigned i = 0; i < kSlots; i++) {
      RefUop &u = p.uop[i];
      p.uop_valid[i] = get(t.uop_valid_o, i, 1);
      u.pc = get(t.uop_pc_o, 64 * i, 64);
      u.instr = uint32_t(get(t.uop_instr_o, 32 * i, 32));
      u.einstr = uint32_t(get(t.uop_einstr_o, 32 * i, 32));
      u.instr2 = uint32_t(get(t.uop_instr2_o, 32 * i, 32));
      u.rvc = get(t.uop_rvc_o, i, 1);
      u.fused = get(t.uop_fused_o, i, 1);
      u.fu = unsigned(get(t.uop_fu_o, 4 * i, 4));
      u.br = unsigned(get(t.uop_br_o, 3 * i, 3));
      u.rd = unsigned(get(t.uop_rd_o, 5 * i, 5));
      u.rd_v = get(t.uop_rd_v_o, i, 1);
      u.rd_fp = get(t.uop_rd_fp_o, i, 1);
      u.rs1 = unsigned(get(t.uop_rs1_o, 5 * i, 5));
      u.rs1_v = get(t.uop_rs1_v_o, i, 1);
      u.rs1_fp = get(t.uop_rs1_fp_o, i, 1);
      u.rs2 = unsigned(get(t.uop_rs2_o, 5 * i, 5));
      u.rs2_v = get(t.uop_rs2_v_o, i, 1);
      u.rs2_fp = get(t.uop_rs2_fp_o, i, 1);
      u.rs3 = unsigned(get(t.uop_rs3_o, 5 * i, 5));
      u.rs3_v = get(t.uop_rs3_v_o, i, 1);
      u.imm = get(t.uop_imm_o, 64 * i, 64);
      u.fault = get(t.uop_fault_o, i, 1);
      u.cause = unsigned(get(t.uop_cause_o, 5 * i, 5));
      u.tval = get(t.uop_tval_o, 64 * i, 64);
      p.uop_ftq_idx[i] = unsigned(get(t.uop_ftq_idx_o, 6 * i, 6));
      p.uop_offset[i] = unsigned(get(t.uop_offset_o, 4 * i, 4));
      p.uop_last[i] = get(t.uop_last_o, i, 1);
      p.uop_pred_taken[i] = get(t.uop_pred_taken_o, i, 1);
      p.uop_pred_target[i] = get(t.uop_pred_target_o, 64 * i, 64);
    }

    p.arvalid = t.m_axi_arvalid_o;
    p.araddr = t.m_axi_araddr_o;
    p.arid = t.m_axi_arid_o;
    p.arlen = t.m_axi_arlen_o;
    p.arsize = t.m_axi_arsize_o;
    p.arburst = t.m_axi_arburst_o;
    p.arprot = t.m_axi_arprot_o;
    p.arcache = t.m_axi_arcache_o;
    p.rready = t.m_axi_rready_o;

    p.tlb_req_valid = t.tlb_req_valid_o;
    p.tlb_req_vpn = t.tlb_req_vpn_o;
    p.tlb_req_asid = t.tlb_req_asid_o;
    p.events = unsigned(t.event_o);
  }

  void clock() override {
    context_->timeInc(1);
    top_->clk_i = 1;
    top_->eval();
    context_->timeInc(1);
  }

  void finish() override { top_->final(); }

 private:
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnfe_top> top_;
};

}  // namespace

Dut *make_dut(int argc, char **argv, uint32_t seed) { return new VerilatedDut(argc, argv, seed); }

// parity flips, spread over the first nine tenths of the committed instructions
namespace {
unsigned parity_flip_count = 0;
const uint64_t *parity_flip_progress = nullptr;
uint64_t parity_flip_total = 1;
}  // namespace

void dut_set_parity_flips(unsigned count, const uint64_t *committed, uint64_t total) {
  parity_flip_count = count;
  parity_flip_progress = committed;
  parity_flip_total = total ? total : 1;
}

extern "C" unsigned nfe_parity_flip_count() { return parity_flip_count; }

extern "C" unsigned nfe_parity_flips_due() {
  if (!parity_flip_progress) return 0;
  uint64_t due = *parity_flip_progress * parity_flip_count * 10 / (parity_flip_total * 9) + 1;
  return unsigned(std::min<uint64_t>(due, parity_flip_count));
}

// micro-op cache flips, spread the same way
namespace {
unsigned uoc_flip_count = 0;
}  // namespace

void dut_set_uoc_parity_flips(unsigned count) { uoc_flip_count = count; }

extern "C" unsigned nfe_uoc_parity_flip_count() { return uoc_flip_count; }

extern "C" unsigned nfe_uoc_parity_flips_due() {
  if (!parity_flip_progress) return 0;
  uint64_t due = *parity_flip_progress * uoc_flip_count * 10 / (parity_flip_total * 9) + 1;
  return unsigned(std::min<uint64_t>(due, uoc_flip_count));
}

// assertion failures, recorded so that a run may expect one
namespace {
bool expect_assertions = false;
unsigned assertion_failures = 0;
std::string first_assertion;
}  // namespace

void dut_expect_assertions(bool on) { expect_assertions = on; }

unsigned dut_assertion_failures(std::string &first) {
  first = first_assertion;
  return assertion_failures;
}

#ifdef VL_USER_STOP
bool dut_assertions_recorded() { return true; }

// every failing assertion of the model ends here with its source line, once the error limit is reached
void vl_stop(const char *filename, int linenum, const char *hier) {
  if (!assertion_failures) first_assertion = std::string(filename) + ":" + std::to_string(linenum);
  assertion_failures++;
  if (expect_assertions) return;
  vl_fatal(filename, linenum, hier, "Verilog $stop");
}
#else
bool dut_assertions_recorded() { return false; }
#endif
// parity drops go to the AXI model, and a flip shortfall waits behind the run's own failure
namespace {

std::string flip_shortfall;

}  // namespace

std::string dut_flip_shortfall() { return flip_shortfall; }

extern "C" void nfe_icache_parity_drop(unsigned set, unsigned long long tag, unsigned char tag_flipped) {
  axi_parity_drop(set, tag, tag_flipped);
}

extern "C" void nfe_flip_shortfall(const char *text) {
  if (flip_shortfall.empty()) flip_shortfall = text;
}
