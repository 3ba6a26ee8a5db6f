#include "kernel/sigtools.h"
#include "kernel/yosys.h"

USING_YOSYS_NAMESPACE
PRIVATE_NAMESPACE_BEGIN

// Per-bit values kept per wire, since hashing every bit of a large flat design is slow.
template <typename T> struct BitTable {
  dict<RTLIL::Wire *, std::vector<T>> values;

  T &at(const RTLIL::SigBit &bit) {
    std::vector<T> &row = values[bit.wire];
    if (row.empty()) row.resize(bit.wire->width, T());
    return row[bit.offset];
  }

  void add(const RTLIL::SigSpec &sig, T step) {
    for (auto &chunk : sig.chunks()) {
      if (!chunk.wire) continue;
      std::vector<T> &row = values[chunk.wire];
      if (row.empty()) row.resize(chunk.wire->width, T());
      for (int i = 0; i < chunk.width; i++) row[chunk.offset + i] += step;
    }
  }
};

struct SliceWidePass : public Pass {
  SliceWidePass() : Pass("slice_wide", "cut wide $mux, $bwmux, $bmux and $buf cells into slices") {}

  void help() override {
    log("\n");
    log("    slice_wide [-width <bits>] [selection]\n");
    log("\n");
    log("Replaces every selected $mux, $bwmux, $bmux and $buf cell wider than <bits>\n");
    log("(default 64) by cells of at most <bits> output bits each. Each slice reads and\n");
    log("drives the same bits as the part of the wide cell it replaces, so drivers,\n");
    log("readers and bit-level paths are unchanged. check spends time quadratic in the\n");
    log("port width of these cells, or treats a wide $bmux as one node joining all its bits.\n");
    log("Then drops such cells whose outputs nobody reads, where that leaves every\n");
    log("finding of check the same.\n");
    log("\n");
  }

  void execute(std::vector<std::string> args, RTLIL::Design *design) override {
    int width = 64;
    size_t argidx;
    for (argidx = 1; argidx < args.size(); argidx++) {
      if (args[argidx] == "-width" && argidx + 1 < args.size()) {
        width = std::stoi(args[++argidx]);
        continue;
      }
      break;
    }
    extra_args(args, argidx, design);
    if (width < 1) log_cmd_error("Slice width must be positive.\n");

    log_header(design, "Executing SLICE_WIDE pass.\n");
    int cut = 0;
    int made = 0;

    for (auto module : design->selected_modules()) {
      std::vector<RTLIL::Cell *> wide;
      for (auto cell : module->selected_cells()) {
        if (!cell->type.in(ID($mux), ID($bwmux), ID($buf), ID($bmux))) continue;
        if (cell->getParam(ID::WIDTH).as_int() > width) wide.push_back(cell);
      }

      for (auto cell : wide) {
        int total = cell->getParam(ID::WIDTH).as_int();
        RTLIL::SigSpec sig_a = cell->getPort(ID::A);
        RTLIL::SigSpec sig_y = cell->getPort(ID::Y);
        bool has_b = cell->type.in(ID($mux), ID($bwmux));
        RTLIL::SigSpec sig_b = has_b ? cell->getPort(ID::B) : RTLIL::SigSpec();
        RTLIL::SigSpec sig_s = cell->type == ID($buf) ? RTLIL::SigSpec() : cell->getPort(ID::S);
        int ways = cell->type == ID($bmux) ? 1 << GetSize(sig_s) : 1;
        log_assert(GetSize(sig_a) == total * ways && GetSize(sig_y) == total);
        std::string src = cell->get_src_attribute();
        RTLIL::IdString type = cell->type;
        module->remove(cell);

        for (int offset = 0; offset < total; offset += width) {
          int length = std::min(width, total - offset);
          RTLIL::IdString name = NEW_ID;
          RTLIL::SigSpec a;
          for (int way = 0; way < ways; way++) a.append(sig_a.extract(way * total + offset, length));
          RTLIL::SigSpec y = sig_y.extract(offset, length);
          if (type == ID($bmux))
            module->addBmux(name, a, sig_s, y, src);
          else if (type == ID($mux))
            module->addMux(name, a, sig_b.extract(offset, length), sig_s, y, src);
          else if (type == ID($bwmux))
            module->addBwmux(name, a, sig_b.extract(offset, length), sig_s.extract(offset, length), y, src);
          else
            module->addBuf(name, a, y, false, src);
          made++;
        }
        cut++;
      }
    }

    log("Cut %d cells into %d slices.\n", cut, made);

    // DEAD SLICES
    // A cell whose outputs nobody reads is dropped only where check would report the same
    // problems without it. Every output bit must be a wire with this cell as its only driver,
    // and every input bit a constant, driven, or still read by some other cell or port.
    // A cell on a loop is always read, so no loop is lost.
    int dropped = 0;
    for (auto module : design->selected_modules()) {
      if (!module->processes.empty()) continue;
      SigMap sigmap(module);
      BitTable<int> readers;
      BitTable<int> drivers;
      for (auto wire : module->wires()) {
        if (wire->port_output) readers.add(sigmap(wire), 1);
        if (wire->port_input) drivers.add(sigmap(wire), 1);
      }
      for (auto cell : module->cells()) {
        for (auto &conn : cell->connections()) {
          RTLIL::SigSpec sig = sigmap(conn.second);
          if (cell->input(conn.first)) readers.add(sig, 1);
          if (cell->output(conn.first)) drivers.add(sig, 1);
        }
      }

      BitTable<RTLIL::Cell *> driver_cell;
      std::vector<RTLIL::Cell *> work;
      for (auto cell : module->selected_cells()) {
        if (!cell->type.in(ID($mux), ID($bwmux), ID($buf), ID($bmux))) continue;
        for (auto bit : sigmap(cell->getPort(ID::Y))) {
          if (bit.wire) driver_cell.at(bit) = cell;
        }
        work.push_back(cell);
      }

      // Dropping a cell can leave the cell that drives it unread, so that one is tried again.
      pool<RTLIL::Cell *> gone;
      while (!work.empty()) {
        RTLIL::Cell *cell = work.back();
        work.pop_back();
        if (gone.count(cell)) continue;
        RTLIL::SigSpec sig_y = sigmap(cell->getPort(ID::Y));
        bool unread = true;
        for (auto bit : sig_y) {
          if (!bit.wire || readers.at(bit) != 0 || drivers.at(bit) != 1) unread = false;
        }
        if (!unread) continue;
        RTLIL::SigSpec sig_in;
        for (auto &conn : cell->connections()) {
          if (cell->input(conn.first)) sig_in.append(sigmap(conn.second));
        }
        bool kept = true;
        for (auto bit : sig_in) {
          if (bit.wire && readers.at(bit) < 2 && drivers.at(bit) == 0) kept = false;
        }
        if (!kept) continue;
        for (auto bit : sig_in) {
          if (!bit.wire) continue;
          if (--readers.at(bit) == 0 && driver_cell.at(bit) != nullptr) {
            work.push_back(driver_cell.at(bit));
          }
        }
        for (auto bit : sig_y) {
          drivers.at(bit)--;
          driver_cell.at(bit) = nullptr;
        }
        gone.insert(cell);
      }
      for (auto cell : gone) module->remove(cell);
      dropped += GetSize(gone);
    }

    log("Dropped %d cells that nobody reads.\n", dropped);
  }
} SliceWidePass;

PRIVATE_NAMESPACE_END
