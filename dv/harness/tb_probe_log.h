// =============================================================================
// tb_probe_log.h
// Recorded probe stream for port-only runs
// =============================================================================
#pragma once

#include <zlib.h>

#include <cstdint>
#include <cstdio>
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
        std::string head = std::string(kMagic) + " " + test + " " + layout() + "\n";
        if (write_) {
            if (gzwrite(file_, head.data(), (unsigned)head.size()) != (int)head.size())
                return err = "cannot write " + path, false;
            return true;
        }
        std::string seen(head.size(), '\0');
        if (gzread(file_, &seen[0], (unsigned)seen.size()) != (int)seen.size() || seen != head)
            return err = path + " is not a probe record of test " + test + " with this harness", false;
        return true;
    }

    // A replay compares the outputs with the record: none, every bit, or
    // only the fields that the record shows valid
    enum class Ports { none, all, valid };
    void compare_ports(Ports mode) { compare_ = mode; }

    bool active() const { return file_ != nullptr; }
    bool replaying() const { return file_ && !write_; }

    // Records the inputs, outputs and internal probes of one cycle, or
    // checks the inputs (and outputs, if asked) against the record and
    // loads the recorded internal probes
    bool step(uint64_t cycle, const akb::PortIn& in, akb::Probe& pr, std::string& err) {
        buffer_.clear();
        inputs(const_cast<akb::PortIn&>(in));
        size_t input_bytes = buffer_.size();
        ports(pr);
        size_t port_bytes = buffer_.size() - input_bytes;
        internal(pr);
        if (write_) {
            if (gzwrite(file_, buffer_.data(), (unsigned)buffer_.size()) != (int)buffer_.size())
                return err = "probe record write failed", false;
            return true;
        }

        std::vector<uint8_t> recorded_bytes(buffer_.size());
        int got = gzread(file_, recorded_bytes.data(), (unsigned)recorded_bytes.size());
        if (got != (int)recorded_bytes.size())
            return err = "probe record ends before cycle " + std::to_string(cycle), false;
        std::vector<uint8_t> own;
        own.swap(buffer_);
        buffer_.swap(recorded_bytes);
        load_ = true;

        // Outputs are registered, so a difference there comes before any
        // input that it changes
        if (compare_ != Ports::none) {
            akb::Probe recorded;
            pos_ = input_bytes;
            ports(recorded);
            std::string diff = port_difference(recorded, pr, compare_ == Ports::valid);
            if (!diff.empty()) {
                load_ = false;
                return err = "outputs of cycle " + std::to_string(cycle) + " differ from the recorded run: " + diff,
                       false;
            }
        }
        if (std::memcmp(own.data(), buffer_.data(), input_bytes) != 0) {
            load_ = false;
            return err = "inputs of cycle " + std::to_string(cycle) + " differ from the recorded run, " +
                         (compare_ == Ports::all ? "while every output so far agreed, so the stimulus differs"
                                                 : "so the ports differed from the recorded run in an earlier cycle"),
                   false;
        }
        pos_ = input_bytes + port_bytes;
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
    static constexpr const char* kMagic = "akb-probe-record 5";

    gzFile               file_ = nullptr;
    bool                 write_ = false;
    bool                 load_ = false;
    size_t               pos_ = 0;
    Ports                compare_ = Ports::none;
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

    // Byte counts of one cycle, in the header so that tools can find a cycle
    std::string layout() {
        akb::PortIn in;
        akb::Probe pr;
        buffer_.clear();
        inputs(in);
        size_t n_in = buffer_.size();
        ports(pr);
        size_t n_ports = buffer_.size() - n_in;
        internal(pr);
        size_t n_probes = buffer_.size() - n_in - n_ports;
        buffer_.clear();
        return "inputs=" + std::to_string(n_in) + " ports=" + std::to_string(n_ports) +
               " probes=" + std::to_string(n_probes);
    }

    // Inputs
    void inputs(akb::PortIn& in) {
        fields(in.rst_n, in.fetch_stall, in.dec_valid, in.dec_hart, in.dec_idx, in.dec_off, in.dec_kind, in.dec_next,
               in.dec_call, in.dec_cmp, in.exe_valid, in.exe_hart, in.exe_idx, in.exe_off, in.exe_taken, in.exe_next,
               in.exe_type, in.exe_cmp, in.ret_valid, in.ret_hart, in.ret_idx, in.ret_outcome, in.psel, in.penable,
               in.pwrite, in.paddr, in.pwdata, in.pstrb, in.pprot);
    }

    // Outputs, in port order
    void ports(akb::Probe& p) {
        fields(p.ready, p.fetch_valid, p.fetch_hart, p.fetch_idx, p.fetch_role, p.fetch_pc, p.fetch_end,
               p.fetch_cross, p.fetch_slot_valid, p.fetch_slot_offset, p.fetch_slot_taken, p.fetch_next, p.prdata,
               p.pready, p.pslverr, p.pmu);
    }

    static std::string hex(uint64_t v) {
        char text[24];
        std::snprintf(text, sizeof text, "0x%llx", (unsigned long long)v);
        return text;
    }

    // Every output field that differs, with the recorded and the seen value.
    // A lane's fields count when the recorded lane is valid, read data and
    // error when the recorded pready_o is high.
    static std::string port_difference(const akb::Probe& r, const akb::Probe& s, bool valid_only) {
        std::string text;
        auto check = [&](const std::string& port, uint64_t recorded, uint64_t seen, int qualified) {
            if (recorded == seen || (valid_only && qualified == 0)) return;
            if (!text.empty()) text += "; ";
            text += port + " recorded " + hex(recorded) + ", seen " + hex(seen);
            if (qualified == 0) text += " (not valid in the record)";
        };
        check("ready_o", r.ready, s.ready, -1);
        check("fetch_valid_o", (uint64_t)r.fetch_valid, (uint64_t)s.fetch_valid, -1);
        check("fetch_hart_o", (uint64_t)r.fetch_hart, (uint64_t)s.fetch_hart, r.fetch_valid != 0);
        for (int l = 0; l < 2; l++) {
            int valid = (r.fetch_valid >> l) & 1;
            std::string lane = " lane " + std::to_string(l);
            check("fetch_ftq_idx_o" + lane, (uint64_t)r.fetch_idx[l], (uint64_t)s.fetch_idx[l], valid);
            check("fetch_role_o" + lane, (uint64_t)r.fetch_role[l], (uint64_t)s.fetch_role[l], valid);
            check("fetch_pc_o" + lane, r.fetch_pc[l], s.fetch_pc[l], valid);
            check("fetch_end_o" + lane, (uint64_t)r.fetch_end[l], (uint64_t)s.fetch_end[l], valid);
            check("fetch_cross_o" + lane, r.fetch_cross[l], s.fetch_cross[l], valid);
            check("fetch_slot_valid_o" + lane, (uint64_t)((r.fetch_slot_valid >> 2 * l) & 3),
                  (uint64_t)((s.fetch_slot_valid >> 2 * l) & 3), valid);
            check("fetch_slot_offset_o" + lane, (uint64_t)((r.fetch_slot_offset >> 8 * l) & 0xff),
                  (uint64_t)((s.fetch_slot_offset >> 8 * l) & 0xff), valid);
            check("fetch_slot_taken_o" + lane, (uint64_t)((r.fetch_slot_taken >> 2 * l) & 3),
                  (uint64_t)((s.fetch_slot_taken >> 2 * l) & 3), valid);
            check("fetch_next_pc_o" + lane, r.fetch_next[l], s.fetch_next[l], valid);
        }
        check("prdata_o", r.prdata, s.prdata, r.pready);
        check("pready_o", r.pready, s.pready, -1);
        check("pslverr_o", r.pslverr, s.pslverr, r.pready);
        check("pmu_event_o", r.pmu, s.pmu, -1);
        return text;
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
