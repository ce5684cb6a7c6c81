// =============================================================================
// tb_probe_log.h
// Recorded probe stream for port-only runs
// =============================================================================
#pragma once

#include <zlib.h>

#include <cstdint>
#include <cstring>
#include <string>
#include <vector>

#include "akb_model.h"

namespace tb {

class ProbeLog {
public:
    ~ProbeLog() { close(); }

    bool open(const std::string& path, bool write, const std::string& test, std::string& err) {
        file_ = gzopen(path.c_str(), write ? "wb1" : "rb");
        if (!file_) return err = "cannot open " + path, false;
        write_ = write;
        std::string head = std::string(kMagic) + " " + test + "\n";
        if (write_) {
            if (gzwrite(file_, head.data(), (unsigned)head.size()) != (int)head.size())
                return err = "cannot write " + path, false;
            return true;
        }
        std::string seen(head.size(), '\0');
        if (gzread(file_, &seen[0], (unsigned)seen.size()) != (int)seen.size() || seen != head)
            return err = path + " is not a probe record of test " + test, false;
        return true;
    }

    bool active() const { return file_ != nullptr; }
    bool replaying() const { return file_ && !write_; }

    // Records the inputs and internal probes of one cycle, or checks the
    // inputs against the record and loads the recorded probes
    bool step(uint64_t cycle, const akb::PortIn& in, akb::Probe& pr, std::string& err) {
        buffer_.clear();
        inputs(const_cast<akb::PortIn&>(in));
        size_t input_bytes = buffer_.size();
        internal(pr);
        if (write_) {
            if (gzwrite(file_, buffer_.data(), (unsigned)buffer_.size()) != (int)buffer_.size())
                return err = "probe record write failed", false;
            return true;
        }

        std::vector<uint8_t> seen(buffer_.size());
        int got = gzread(file_, seen.data(), (unsigned)seen.size());
        if (got != (int)seen.size())
            return err = "probe record ends before cycle " + std::to_string(cycle), false;
        if (std::memcmp(seen.data(), buffer_.data(), input_bytes) != 0)
            return err = "inputs of cycle " + std::to_string(cycle) + " differ from the recorded run, so the ports " +
                         "differed from the recorded run in an earlier cycle",
                   false;
        buffer_.swap(seen);
        pos_ = input_bytes;
        load_ = true;
        internal(pr);
        load_ = false;
        return true;
    }

    bool at_end() {
        uint8_t extra;
        return gzread(file_, &extra, 1) == 0;
    }

    void close() {
        if (file_) gzclose(file_);
        file_ = nullptr;
    }

private:
    static constexpr const char* kMagic = "akb-probe-record 4";

    gzFile               file_ = nullptr;
    bool                 write_ = false;
    bool                 load_ = false;
    size_t               pos_ = 0;
    std::vector<uint8_t> buffer_;

    template <class T>
    void field(T& v) {
        if (load_) {
            std::memcpy(&v, buffer_.data() + pos_, sizeof v);
            pos_ += sizeof v;
        } else {
            const uint8_t* p = reinterpret_cast<const uint8_t*>(&v);
            buffer_.insert(buffer_.end(), p, p + sizeof v);
        }
    }

    void field(akb::Bits& b) {
        for (uint32_t& w : b.words) field(w);
    }

    template <class... T>
    void fields(T&... v) {
        (field(v), ...);
    }

    // Inputs
    void inputs(akb::PortIn& in) {
        fields(in.rst_n, in.fetch_stall, in.dec_valid, in.dec_hart, in.dec_idx, in.dec_off, in.dec_kind, in.dec_next,
               in.dec_call, in.dec_cmp, in.exe_valid, in.exe_hart, in.exe_idx, in.exe_off, in.exe_taken, in.exe_next,
               in.exe_type, in.exe_cmp, in.ret_valid, in.ret_hart, in.ret_idx, in.ret_outcome, in.psel, in.penable,
               in.pwrite, in.paddr, in.pwdata, in.pstrb, in.pprot);
    }

    // Every probe that is not a port
    void internal(akb::Probe& p) {
        fields(p.p0_valid, p.p0_hart, p.p0_pc, p.p0_blank, p.p1_override, p.p1_disc_b, p.p3_override);
        fields(p.cmt_valid, p.cmt_hart, p.cmt_idx, p.cmt_role, p.cmt_entry, p.cmt_target);
        fields(p.hist_spec, p.hist_final, p.hist_rep, p.final_cnt, p.rep_cnt, p.ras_ptr, p.ras_stack);
        fields(p.trn_commit, p.trn_btb_write, p.trn_ind_write, p.trn_drop, p.have_writes);
        fields(p.trn_bdisc, p.trn_build_valid, p.trn_build_hart);
        fields(p.have_grants, p.wread_p1, p.rd0_grant, p.rd1_grant);
        fields(p.bst_we, p.bst_wrow, p.bst_wdata, p.bst_wmask, p.w2d_we, p.w2d_wrow, p.w2d_wdata);
        fields(p.w1d_we, p.w1d_wword, p.w1d_wdata, p.w1d_wmask, p.theta_we, p.theta, p.tc);
        fields(p.btb_set, p.btb_way, p.btb_valid_ways, p.btb_alloc, p.btb_s1_new, p.btb_entry, p.btb_s1_target,
               p.btb_pc, p.ind_idx, p.ind_entry);
        fields(p.loop_valid, p.loop_hart, p.loop_slot_valid, p.loop_hit, p.loop_alloc, p.loop_taken, p.loop_id,
               p.loop_cnt, p.loop_pc);
        fields(p.have_sc, p.sc_rvalid, p.sc_bias_row, p.sc_short_row, p.sc_long_row, p.sc_we, p.sc_wbias_row,
               p.sc_wshort_row, p.sc_wlong_row, p.sc_bias_wdata, p.sc_short_wdata, p.sc_long_wdata, p.sc_theta_we,
               p.sc_theta, p.sc_tc);
    }
};

}  // namespace tb
