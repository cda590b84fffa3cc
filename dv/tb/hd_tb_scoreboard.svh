// =============================================================================
// hd_tb_scoreboard.svh
// Status and byte checks against the model, ffmpeg round trip
// =============================================================================

import "DPI-C" function chandle hd_tb_file_open(
  string path,
  int for_write
);
import "DPI-C" function void hd_tb_file_put(
  chandle file,
  int value
);
import "DPI-C" function int hd_tb_file_get(chandle file);
import "DPI-C" function void hd_tb_file_close(chandle file);

// -----------------------------------------------------------------------------
// One submitted job and what came back
// -----------------------------------------------------------------------------

class hd_tb_entry;
  hd_tb_job     job;
  hd_tb_expect  expected;
  hd_tb_status  status;
  byte unsigned output_bytes [$];
  bit           done;
  int           submit_index;
  longint       cycle_limit;
  string        limit_note;
endclass

// Most bit-planes a block may code for each decoder. ffmpeg 7.1 refuses a
// block whose nonzerobits exceed 30, and OpenJPEG 2.5 one whose
// bpno_plus_one reaches 31; both count the coded planes.
localparam int FFMPEG_PLANES_MAX = 30;
localparam int OPJ_PLANES_MAX = 30;

class hd_tb_scoreboard;
  hd_tb_mem   mem;
  hd_tb_entry pending        [$];
  hd_tb_entry finished       [$];
  int         checked;
  int         compared_bytes;
  int         decoded_images;
  string      work_dir            = "build/tb_top";
  string      recon_script        = "dv/tb/hd_tb_recon97.py";
  string      twin_script         = "dv/tb/hd_tb_opj_twin.py";
  string      walk_script         = "dv/tb/hd_tb_j2kwalk.py";
  string      jj2000_source       = "dv/tb/hd_tb_jj2000.java";
  string      grid_script         = "dv/tb/hd_tb_grid_twin.py";

  // figures of the run
  int         budget_layers;
  int         filled_layers;
  int         short_layers;
  int         excused_layers;
  real        lowest_fill         = 2.0;
  string      lowest_fill_case    = "none";
  real        lowest_excused      = 2.0;
  string      lowest_excused_case = "none";
  int         checked_spans;
  int         ffmpeg_waived;
  int         opj_waived;
  int         unconfirmed;
  int         roi_bypass_read;
  int         jj2000_read;
  // Images decoded by OpenJPEG because ffmpeg states a feature it does not
  // implement, and images read through OpenJPEG's MCT-free twin
  int         ffmpeg_limits;
  string      limit_cases         [$];
  int         opj_twins;
  int         ffmpeg_twins;
  int         grid_twins;
  int         lossy_checked;
  int         lossy_unjudged;
  hd_tb_cover plan_cover;
  int         model_only;
  int         truncated_images;
  int         truncated_tiles;
  longint     partial_samples;

  // Tiles whose layers leave passes out, so their samples are not compared
  hd_model_pkg::box_t skipped[$];
  longint     compared_samples;
  int         judged_components;
  real        worst_judged        = -1.0;
  string      worst_judged_case   = "none";
  real        worst_unjudged      = -1.0;
  string      worst_unjudged_case = "none";
  real        worst_decoder       = -1.0;
  string      worst_decoder_case  = "none";
  string      recon_miss;

  function new(hd_tb_mem mem);
    this.mem = mem;
    plan_cover = new();
  endfunction

  function hd_tb_entry add(hd_tb_job job, hd_tb_expect expected, int submit_index);
    hd_tb_entry entry = new();
    entry.job          = job;
    entry.expected     = expected;
    entry.submit_index = submit_index;
    pending.push_back(entry);
    return entry;
  endfunction

  // ---------------------------------------------------------------------------
  // Where an offset lies in a codestream
  // ---------------------------------------------------------------------------

  static function string locate(const ref byte unsigned bytes[$], int unsigned offset);
    int unsigned position = 0;
    int          tile_part = -1;
    while (position + 1 < bytes.size()) begin
      bit [15:0] marker = {bytes[position], bytes[position+1]};
      int unsigned length;
      if (marker == 16'hff4f) begin
        if (offset < position + 2) return "SOC";
        position += 2;
        continue;
      end
      if (marker == 16'hffd9) return "EOC";
      if (marker[15:8] != 8'hff || position + 3 >= bytes.size())
        return $sformatf("unparsed data at %0d", position);
      length = {bytes[position+2], bytes[position+3]};
      if (marker == 16'hff90) begin
        int unsigned psot = position + 6 + 4 <= bytes.size() ?
            {bytes[position+6], bytes[position+7], bytes[position+8], bytes[position+9]} : 0;
        int unsigned isot = {bytes[position+4], bytes[position+5]};
        int unsigned end_of_part = (psot == 0) ? bytes.size() : position + psot;
        tile_part++;
        if (offset < end_of_part) begin
          int unsigned scan = position;
          while (scan + 1 < end_of_part) begin
            bit [15:0] inner = {bytes[scan], bytes[scan+1]};
            if (inner == 16'hff93) begin
              if (offset < scan + 2) return $sformatf("SOD of tile %0d part %0d", isot, tile_part);
              return $sformatf(
                  "packet data of tile %0d part %0d, %0d bytes after SOD",
                  isot,
                  tile_part,
                  offset - scan - 2
              );
            end
            if (offset < scan + 2 + {bytes[scan+2], bytes[scan+3]})
              return $sformatf(
                  "marker %04h in tile %0d part %0d header, byte %0d",
                  inner,
                  isot,
                  tile_part,
                  offset - scan
              );
            scan += 2 + {bytes[scan+2], bytes[scan+3]};
          end
          return $sformatf("tile %0d part %0d", isot, tile_part);
        end
        position = end_of_part;
        continue;
      end
      if (offset < position + 2 + length)
        return $sformatf("main header marker %04h, byte %0d", marker, offset - position);
      position += 2 + length;
    end
    return "past the end of the codestream";
  endfunction

  // ---------------------------------------------------------------------------
  // Status entry from the encoder
  // ---------------------------------------------------------------------------

  // Several images can have a pending job of the same tile index, and a
  // refusal overtakes the tiles in flight, so a refusal goes to the oldest
  // such job that the model refuses and any other result to the oldest
  // that it does not. Without such a job the oldest of the index is taken.
  function void complete(hd_tb_status status);
    hd_tb_entry entry;
    int index = -1;
    int fallback = -1;
    foreach (pending[i]) begin
      if (pending[i].job.tile_index() != status.tile) continue;
      if (fallback < 0) fallback = i;
      if (pending[i].expected.valid &&
          ((pending[i].expected.result == 1) == (status.result == 1))) begin
        index = i;
        break;
      end
    end
    if (index < 0) index = fallback;
    if (index < 0) begin
      hd_tb_report::error({"status for no pending job: ", status.describe()});
      return;
    end
    entry = pending[index];
    pending.delete(index);
    entry.status = status;
    entry.done   = 1;
    finished.push_back(entry);
    check(entry);
  endfunction

  function void check(hd_tb_entry entry);
    hd_tb_job    job = entry.job;
    hd_tb_status status = entry.status;
    int          expect_result = entry.expected.valid ? entry.expected.result : -1;
    int          expect_flags = entry.expected.valid ? entry.expected.flags : -1;
    string       tag = $sformatf("%s (tile %0d)", job.name, status.tile);

    checked++;
    plan_cover.sample(job, entry.expected.facts, status);
    // a directed result overrides the model, and its flags are checked only when given
    if (job.expect_result >= 0) begin
      expect_result = job.expect_result;
      expect_flags  = job.expect_flags;
    end
    hd_tb_report::info({"status ", tag, ": ", status.describe()});

    if (expect_result < 0) begin
      hd_tb_report::error({tag, ": no expected result (", entry.expected.note, ")"});
      return;
    end
    if (status.result != expect_result)
      hd_tb_report::error($sformatf(
                          "%s: result 0x%02h, expected 0x%02h", tag, status.result, expect_result));
    if (expect_flags >= 0 && status.flags != expect_flags)
      hd_tb_report::error($sformatf(
                          "%s: flags 0x%02h, expected 0x%02h", tag, status.flags, expect_flags));
    if (status.result != 0) begin
      if (status.result == 1 && status.bytes != 0)
        hd_tb_report::error($sformatf("%s: refused job reports %0d bytes", tag, status.bytes));
      return;
    end

    mem.read_bytes(job.out_addr, status.bytes, entry.output_bytes);
    if (!entry.expected.valid) begin
      hd_tb_report::error({tag, ": output not compared (", entry.expected.note, ")"});
      return;
    end
    compare_bytes(tag, entry.output_bytes, entry.expected.bytes, entry.expected);
    check_layers(tag, entry);
    check_marker_rule(tag, entry);
  endfunction

  // A differing Psot is reported and passed over, so the message names the
  // first differing packet byte behind it
  function void compare_bytes(string tag, const ref byte unsigned got[$],
                              const ref byte unsigned want[$], input hd_tb_expect expected);
    int unsigned count = (got.size() < want.size()) ? got.size() : want.size();
    bit          dumped = 0;
    for (int unsigned i = 0; i < count; i++) begin
      if (got[i] != want[i] && !dumped) begin
        dump_streams(tag, got, want);
        dumped = 1;
      end
      if (got[i] != want[i] && in_psot(expected, i)) begin
        hd_tb_report::info($sformatf("%s: byte %0d is 0x%02h, model 0x%02h, in %s", tag, i, got[i],
                                     want[i], expected.where(i)));
        continue;
      end
      if (got[i] != want[i]) begin
        hd_tb_report::error($sformatf(
                            "%s: byte %0d is 0x%02h, model 0x%02h, in %s (%s)",
                            tag,
                            i,
                            got[i],
                            want[i],
                            expected.where(
                                i
                            ),
                            locate(
                                want, i
                            )
                            ));
        return;
      end
    end
    if (got.size() != want.size() && !dumped) dump_streams(tag, got, want);
    if (got.size() != want.size())
      hd_tb_report::error($sformatf(
                          "%s: %0d bytes written, model %0d, first difference at %0d in %s (%s)",
                          tag,
                          got.size(),
                          want.size(),
                          count,
                          expected.where(
                              count
                          ),
                          locate(
                              want, count
                          )
                          ));
    compared_bytes += count;
  endfunction

  // Bytes 6 to 9 of an SOT segment hold Psot
  static function bit in_psot(hd_tb_expect expected, int unsigned offset);
    foreach (expected.spans[i])
    if (expected.spans[i].name == "SOT" && offset >= expected.spans[i].offset + 6 &&
        offset < expected.spans[i].offset + 10)
      return 1;
    return 0;
  endfunction

  // Both codestreams of a mismatch go next to the test's other files
  function void dump_streams(string tag, const ref byte unsigned got[$],
                             const ref byte unsigned want[$]);
    string base = {work_dir, "/", tag.substr(0, tag.len() - 1)};
    chandle file;
    foreach (base[i]) if (base[i] == " " || base[i] == "(" || base[i] == ")") base[i] = "_";
    file = hd_tb_file_open({base, ".rtl.j2c"}, 1);
    if (file != null) begin
      foreach (got[i]) hd_tb_file_put(file, got[i]);
      hd_tb_file_close(file);
    end
    file = hd_tb_file_open({base, ".model.j2c"}, 1);
    if (file != null) begin
      foreach (want[i]) hd_tb_file_put(file, want[i]);
      hd_tb_file_close(file);
    end
    hd_tb_report::info({tag, ": codestreams written to ", base, ".rtl.j2c and .model.j2c"});
  endfunction

  // ---------------------------------------------------------------------------
  // Layer budgets and the marker rule of packet data
  // ---------------------------------------------------------------------------

  // The lossless size, the effective budget and the case of the fill table
  // come from the model, which computes them as the specification defines
  // them. A layer below 97% passes only in a case of that table.
  function void check_layers(string tag, hd_tb_entry entry);
    hd_tb_job    job = entry.job;
    hd_tb_expect expected = entry.expected;
    bit          impossible = entry.status.flags[0];
    for (int l = 0; l < int'(job.layers) && l < expected.layer_bytes.size(); l++) begin
      longint through = expected.layer_bytes[l];
      longint budget = job.budget[l];
      longint lossless = expected.lossless_bytes[l];
      real    fill;
      string  where;
      if (budget == 0) continue;
      budget_layers++;
      if (through > budget && !impossible)
        hd_tb_report::error($sformatf(
                            "%s: layer %0d holds %0d bytes, budget %0d", tag, l, through, budget));
      if (impossible || lossless <= budget) continue;
      fill = real'(through) / real'(budget);
      filled_layers++;
      where = $sformatf("%s layer %0d, %0d of %0d bytes", tag, l, through, budget);
      if (fill < lowest_fill) begin
        lowest_fill      = fill;
        lowest_fill_case = where;
      end
      if (through * 100 >= budget * 97) continue;

      case (expected.fill_case[l])
        hd_model_pkg::FILL_LATER_BUDGET, hd_model_pkg::FILL_HEADER_BITS,
            hd_model_pkg::FILL_TERMINATED, hd_model_pkg::FILL_SIXTEEN,
            hd_model_pkg::FILL_CUT_REST, hd_model_pkg::FILL_CUT_HEADER,
            hd_model_pkg::FILL_CUT_COUNT: begin
          excused_layers++;
          hd_tb_report::info($sformatf(
                             "EXCUSED %s: layer %0d reaches %0d of %0d bytes (%0.1f%%), lossless %0d, %s (%s)",
                             tag,
                             l,
                             through,
                             budget,
                             100.0 * fill,
                             lossless,
                             fill_case_name(
                                 expected.fill_case[l]
                             ),
                             expected.fill_note[l]
                             ));
          if (fill < lowest_excused) begin
            lowest_excused      = fill;
            lowest_excused_case = where;
          end
        end
        default: begin
          short_layers++;
          hd_tb_report::late_error($sformatf(
                                   "%s: layer %0d reaches %0d of its budget of %0d bytes (%0.1f%%), lossless %0d, effective budget %0d, not a case of the fill table: %s (%s)",
                                   tag,
                                   l,
                                   through,
                                   budget,
                                   100.0 * fill,
                                   lossless,
                                   expected.effective_budget[l],
                                   fill_case_name(
                                       expected.fill_case[l]
                                   ),
                                   expected.fill_note[l]
                                   ));
        end
      endcase
    end
  endfunction

  static function string fill_case_name(hd_model_pkg::fill_case_e fill_case);
    case (fill_case)
      hd_model_pkg::FILL_LATER_BUDGET: return "a later budget leaves too little room";
      hd_model_pkg::FILL_HEADER_BITS:  return "one more contribution costs more than the room left";
      hd_model_pkg::FILL_TERMINATED:   return "only whole terminated passes can be taken";
      hd_model_pkg::FILL_SIXTEEN:      return "no cut pass covers the gap and sixteen whole-pass trials do not close it";
      hd_model_pkg::FILL_CUT_REST:     return "the cut count ends inside the rest of an earlier cut pass";
      hd_model_pkg::FILL_CUT_HEADER:   return "the cut block's own header growth takes the gap";
      hd_model_pkg::FILL_CUT_COUNT:    return "the cut count of step 2 leaves room or does not fit";
      hd_model_pkg::FILL_LAST_PASS:    return "a block's last pass cannot be cut before the last layer";
      hd_model_pkg::FILL_STEP_FITS:    return "a block's smallest step still fits";
      default:                         return "the model counts the layer as filled";
    endcase
  endfunction

  // No 0xFF in a packet header or body may be followed by a byte above
  // 0x8F. SOP and EPH are the only markers allowed there.
  function void check_marker_rule(string tag, hd_tb_entry entry);
    byte unsigned out[$] = entry.output_bytes;
    foreach (entry.expected.spans[i]) begin
      hd_model_pkg::span_t span = entry.expected.spans[i];
      int unsigned first = span.offset;
      int unsigned last = span.offset + span.length;
      if (span.kind == hd_model_pkg::SPAN_MARKER) continue;
      if (span.kind == hd_model_pkg::SPAN_PACKET_HEADER) begin
        if (entry.job.sop) first += 6;
        if (entry.job.eph && last >= first + 2) last -= 2;
      end
      for (int unsigned o = first; o < last && o + 1 < out.size(); o++) begin
        if (out[o] == 8'hFF && out[o+1] > 8'h8F)
          hd_tb_report::error($sformatf(
                              "%s: 0xFF followed by 0x%02h at byte %0d, in %s",
                              tag,
                              out[o+1],
                              o,
                              span.name
                              ));
      end
      checked_spans++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Decoding of whole images
  // ---------------------------------------------------------------------------

  // The ffmpeg 7.1 faults listed in the verification plan: ROI blocks, CPRL
  // from unaligned origins and RPCL past an empty resolution
  static function string ffmpeg_fault_class(hd_tb_entry entries[$]);
    foreach (entries[i]) begin
      hd_tb_job job = entries[i].job;
      if (job.roi_enable != 0)
        for (int c = 0; c < job.ncomp; c++) if (job.comp[c].roi_shift != 0) return "ROI";
      if (job.prog == 4) return "CPRL";
      if (job.prog == 2) return "RPCL";
    end
    return "";
  endfunction

  function void decode_image(string case_name, hd_tb_image image, hd_tb_entry entries[$]);
    byte unsigned stream [$];
    chandle       file;
    string        j2k_path = {work_dir, "/", case_name, ".j2k"};
    string        ffmpeg_why;
    string        ffmpeg_limit;
    string        opj_why;
    string        twin_why;
    string        fault;
    int           ffmpeg_state;
    int           opj_state;
    int           planes;
    bit           lossy = 0;

    foreach (entries[i]) begin
      if (!entries[i].done || entries[i].status.result != 0) begin
        hd_tb_report::info($sformatf("%s: not decoded, a tile ended with result 0x%02h", case_name,
                                     entries[i].done ? entries[i].status.result : -1));
        return;
      end
      foreach (entries[i].output_bytes[k]) stream.push_back(entries[i].output_bytes[k]);
      for (int c = 0; c < entries[i].job.ncomp; c++)
      if (entries[i].job.comp[c].irreversible) lossy = 1;
    end
    file = hd_tb_file_open(j2k_path, 1);
    if (file == null) begin
      hd_tb_report::error({"cannot write ", j2k_path});
      return;
    end
    skipped.delete();
    foreach (entries[i])
    if (!entries[i].expected.all_passes)
      skipped.push_back('{entries[i].job.tx0(), entries[i].job.ty0(), entries[i].job.tx1(),
                          entries[i].job.ty1()});
    foreach (stream[i]) hd_tb_file_put(file, stream[i]);
    hd_tb_file_close(file);

    // decoders read an image beyond their grid limits through its grid twin
    if (beyond_grid(entries[0].job)) begin
      string twin = {work_dir, "/", case_name, ".grid.j2k"};
      void'($system({"rm -f ", twin}));
      if ($system($sformatf("python3 %s %s %s > %s.log 2>&1", grid_script, j2k_path, twin, twin)) != 0)
      begin
        hd_tb_report::error({case_name, ": the grid twin could not be written (", twin, ".log)"});
        return;
      end
      grid_twins++;
      hd_tb_report::info($sformatf(
                         "GRID TWIN %s: Xsiz 0x%08h and Ysiz 0x%08h are beyond ffmpeg's picture-size check or OpenJPEG's INT_MAX, every decoder reads %s",
                         case_name,
                         entries[0].job.xsiz,
                         entries[0].job.ysiz,
                         twin
                         ));
      j2k_path = twin;
    end

    // ffmpeg misdecodes ROI blocks, so an ROI image beyond OpenJPEG's limit
    // has no decoder left
    fault = ffmpeg_fault_class(entries);
    planes = coded_planes(entries);
    if (planes > FFMPEG_PLANES_MAX || (planes > OPJ_PLANES_MAX && fault == "ROI")) begin
      model_only++;
      hd_tb_report::info($sformatf(
                         "WAIVED %s: a block codes %0d bit-planes, beyond OpenJPEG's limit of %0d%s, checked against the model only",
                         case_name,
                         planes,
                         OPJ_PLANES_MAX,
                         planes > FFMPEG_PLANES_MAX ?
                             $sformatf(" and ffmpeg's of %0d", FFMPEG_PLANES_MAX) :
                             ", and ffmpeg 7.1 misdecodes ROI blocks"
                         ));
      return;
    end

    if (lossy) begin
      check_lossy(case_name, image, entries, j2k_path, planes > OPJ_PLANES_MAX);
      return;
    end

    // A tile whose layers leave passes out cannot decode to its source, so
    // only the other tiles are compared. Both decoders must still read it.
    if (skipped.size() != 0) begin
      truncated_images++;
      truncated_tiles += skipped.size();
      hd_tb_report::info($sformatf(
                         "%s: %0d of %0d tiles leave passes out, their samples are not compared with the source",
                         case_name,
                         skipped.size(),
                         entries.size()
                         ));
    end
    compared_samples = 0;
    ffmpeg_state = ffmpeg_exact(case_name, image, j2k_path, ffmpeg_why, ffmpeg_limit);
    if (skipped.size() != 0 && ffmpeg_state == 0) partial_samples += compared_samples;
    if (ffmpeg_state == 0 && roi_bypass(entries)) roi_bypass_read++;
    if (planes > OPJ_PLANES_MAX) begin
      if (ffmpeg_state != 0 && fault != "") begin
        model_only++;
        hd_tb_report::info($sformatf(
                           "WAIVED %s: a block codes %0d bit-planes, beyond OpenJPEG's limit of %0d, and ffmpeg differs in its fault class %s (%s), checked against the model only",
                           case_name,
                           planes,
                           OPJ_PLANES_MAX,
                           fault,
                           ffmpeg_why
                           ));
        return;
      end
      if (ffmpeg_state != 0) begin
        hd_tb_report::error({case_name, ": ", ffmpeg_why});
        return;
      end
      decoded_images++;
      opj_waived++;
      hd_tb_report::info($sformatf(
                         "WAIVED %s: ffmpeg matches the source, OpenJPEG not run, a block codes %0d bit-planes, beyond its limit of %0d",
                         case_name,
                         planes,
                         OPJ_PLANES_MAX
                         ));
      return;
    end
    opj_state = opj_exact(case_name, image, j2k_path, opj_why);
    if (roi_bypass(entries) && ffmpeg_state != 0 && opj_state != 0 && unsigned_only(image)) begin
      // ffmpeg misreads background blocks under an ROI shift, and OpenJPEG
      // starts the raw passes s bit-planes late, so JJ2000 judges the image
      string jj2000_why;
      int    jj2000_state = jj2000_exact(case_name, image, j2k_path, jj2000_why);
      if (jj2000_state == 0) begin
        decoded_images++;
        jj2000_read++;
        ffmpeg_waived++;
        opj_waived++;
        hd_tb_report::info({"WAIVED ", case_name, ": JJ2000's decode matches the source (ffmpeg: ",
                            ffmpeg_why, "; OpenJPEG: ", opj_why, ")"});
      end else begin
        hd_tb_report::error({case_name, ": ", jj2000_why, "; ffmpeg: ", ffmpeg_why, "; OpenJPEG: ",
                             opj_why});
      end
    end else if (ffmpeg_state == 0 && opj_state == 0) begin
      decoded_images++;
      hd_tb_report::info($sformatf(
                         "%s: ffmpeg and OpenJPEG decodes match the source (%0d bytes)",
                         case_name,
                         stream.size()
                         ));
    end else if (ffmpeg_state == 0 && opj_state == 1 && mct_levels_differ(entries)) begin
      decoded_images++;
      opj_waived++;
      hd_tb_report::info({
                         "WAIVED ",
                         case_name,
                         ": ffmpeg matches the source, OpenJPEG refuses MCT over components with other level counts"
                         });
    end else if (ffmpeg_state == 0 && roi_bypass(entries)) begin
      decoded_images++;
      opj_waived++;
      hd_tb_report::info({
                         "WAIVED ",
                         case_name,
                         ": ffmpeg matches the source, OpenJPEG starts the raw passes s bit-planes late under an ROI shift: ",
                         opj_why
                         });
    end else if (ffmpeg_state == 0) begin
      hd_tb_report::error({case_name, ": ffmpeg matches the source but OpenJPEG does not: ", opj_why});
    end else if (opj_state == 0 && ffmpeg_limit != "") begin
      decoded_images++;
      note_limit(case_name, ffmpeg_limit, fault, "OpenJPEG's decode matches the source");
    end else if (opj_state == 1 && ffmpeg_state != 0 &&
                 ((mct_levels_differ(entries) && (fault != "" || ffmpeg_limit != "")) ||
                  fault == "CPRL" || fault == "RPCL")) begin
      // Neither decoder reads the image, each for a listed reason of its own,
      // so each reads a twin that steps around its own limit: OpenJPEG the
      // same bytes without MCT, ffmpeg the same packets in LRCP order
      int    opj_twin = -1;
      int    ffmpeg_twin = -1;
      string opj_twin_why;
      string ffmpeg_twin_why;
      string notes = "";
      if (mct_levels_differ(entries)) begin
        opj_twin = opj_twin_exact(case_name, image, entries, j2k_path, opj_twin_why);
        notes = (opj_twin == 0) ?
            "OpenJPEG's decode of the MCT-free twin, with the inverse RCT of the testbench, matches the source" :
            {"OpenJPEG's MCT-free twin: ", opj_twin_why};
        if (opj_twin == 0) opj_twins++;
      end
      if (fault == "CPRL" || fault == "RPCL") begin
        ffmpeg_twin = ffmpeg_twin_exact(case_name, image, j2k_path, ffmpeg_twin_why);
        notes = {notes, notes != "" ? "; " : "", (ffmpeg_twin == 0) ?
                     "ffmpeg's decode of the LRCP twin matches the source" :
                     {"ffmpeg's LRCP twin: ", ffmpeg_twin_why}};
        if (ffmpeg_twin == 0) ffmpeg_twins++;
      end
      notes = {mct_levels_differ(entries) ? "OpenJPEG refuses MCT over components with other level counts" :
                   {"OpenJPEG refuses it (", opj_why, ")"}, "; ", notes};
      // A twin that decodes to other samples fails, whatever the other says
      if ((opj_twin == 0 || ffmpeg_twin == 0) && opj_twin != 2 && ffmpeg_twin != 2) begin
        decoded_images++;
        if (ffmpeg_limit != "") note_limit(case_name, ffmpeg_limit, fault, notes);
        else begin
          ffmpeg_waived++;
          hd_tb_report::info({"WAIVED ", case_name, ": ffmpeg differs (", ffmpeg_why,
                              ") in its known fault class ", fault, "; ", notes});
        end
      end else hd_tb_report::error({case_name, ": ", ffmpeg_why, "; ", notes});
    end else if (opj_state == 0 && fault != "") begin
      ffmpeg_waived++;
      decoded_images++;
      hd_tb_report::info({
                         "WAIVED ",
                         case_name,
                         ": ffmpeg differs (",
                         ffmpeg_why,
                         "), OpenJPEG matches the source, known ffmpeg fault class ",
                         fault
                         });
    end else if (fault == "ROI" && roi_bypass(entries)) begin
      unconfirmed++;
      hd_tb_report::info({
                         "WAIVED ",
                         case_name,
                         ": no decoder confirms ROI with bypass, checked against the model only (ffmpeg: ",
                         ffmpeg_why,
                         "; OpenJPEG: ",
                         opj_state == 0 ? "exact" : opj_why,
                         ")"
                         });
    end else begin
      hd_tb_report::error({case_name, ": ", ffmpeg_why, "; OpenJPEG: ", opj_state == 0 ? "exact" : opj_why});
    end
  endfunction

  // ffmpeg 7.1 refuses a grid that fails av_image_check_size() on Xsiz
  // and Ysiz, and OpenJPEG 2.5 coordinates above INT_MAX
  static function bit beyond_grid(hd_tb_job job);
    longint limit = 64'h7FFF_FFFF;
    if (job.xsiz > limit || job.ysiz > limit) return 1;
    return (8 * longint'(job.xsiz) + 1024) * (longint'(job.ysiz) + 128) >= limit;
  endfunction

  static function int coded_planes(hd_tb_entry entries[$]);
    int most = 0;
    foreach (entries[i]) if (entries[i].expected.coded_planes > most) most = entries[i].expected.coded_planes;
    return most;
  endfunction

  // OpenJPEG 2.5 refuses MCT when components 0 to 2 have other level counts
  static function bit mct_levels_differ(hd_tb_entry entries[$]);
    foreach (entries[i]) begin
      hd_tb_job job = entries[i].job;
      if (job.mct && (job.comp[1].levels != job.comp[0].levels ||
                      job.comp[2].levels != job.comp[0].levels))
        return 1;
    end
    return 0;
  endfunction

  // JJ2000's reader clamps signed samples, so it judges unsigned images only
  static function bit unsigned_only(hd_tb_image image);
    for (int c = 0; c < image.ncomp; c++) if (image.is_signed[c]) return 0;
    return 1;
  endfunction

  // A component with an ROI shift and the bypass flag
  static function bit roi_bypass(hd_tb_entry entries[$]);
    foreach (entries[i]) begin
      hd_tb_job job = entries[i].job;
      if (job.roi_enable != 0)
        for (int c = 0; c < job.ncomp; c++)
        if (job.comp[c].roi_shift != 0 && job.comp[c].style[0]) return 1;
    end
    return 0;
  endfunction

  function bit truncated(int unsigned x, int unsigned y);
    foreach (skipped[i])
    if (x >= skipped[i].x0 && x < skipped[i].x1 && y >= skipped[i].y0 && y < skipped[i].y1)
      return 1;
    return 0;
  endfunction

  // The feature that ffmpeg names in its "... is not implemented" warning,
  // or an empty string. ffmpeg 7.1 states such a feature with
  // avpriv_request_sample and then gives up with AVERROR_PATCHWELCOME.
  static function string ffmpeg_feature(string log_path);
    int    fd = $fopen(log_path, "r");
    string line;
    string pattern = " is not implemented";
    if (fd == 0) return "";
    while ($fgets(line, fd) > 0) begin
      for (int i = 0; i + pattern.len() <= line.len(); i++)
      if (line.substr(i, i + pattern.len() - 1) == pattern) begin
        int start = 0;
        for (int k = 0; k + 1 < i; k++) if (line.getc(k) == "]" && line.getc(k + 1) == " ") start = k + 2;
        $fclose(fd);
        return line.substr(start, i - 1);
      end
    end
    $fclose(fd);
    return "";
  endfunction

  // A decoder limit met by an image: ffmpeg states a feature it does not
  // implement, and the image is judged on OpenJPEG's result instead
  function void note_limit(string case_name, string feature, string fault, string result);
    ffmpeg_limits++;
    limit_cases.push_back(case_name);
    hd_tb_report::info({
                       "DECODER LIMIT ",
                       case_name,
                       ": ffmpeg 7.1 does not implement \"",
                       feature,
                       "\"",
                       fault != "" ? {" (the image is in its known fault class ", fault, ")"} : "",
                       ", ",
                       result
                       });
  endfunction

  // 0 exact, 1 not decoded, 2 decoded with a difference. When ffmpeg
  // refuses the image, limit is the feature it states it does not implement.
  function int ffmpeg_exact(string case_name, hd_tb_image image, string j2k_path,
                            output string why, output string limit);
    byte unsigned raw                                           [$];
    chandle       file;
    string        raw_path = {work_dir, "/", case_name, ".raw"};
    string        pix_fmt;
    int           wide = 0;
    int           deepest = 0;
    int           container;
    int           channels = image.ncomp;
    int           expected_size;

    for (int c = 0; c < image.ncomp; c++) begin
      if (image.precision[c] > 8) wide = 1;
      if (image.precision[c] > deepest) deepest = image.precision[c];
    end
    container = wide ? 16 : 8;
    case (channels)
      1: pix_fmt = wide ? "gray16le" : "gray";
      2: pix_fmt = wide ? "ya16le" : "ya8";
      3: pix_fmt = wide ? "rgb48le" : "rgb24";
      default: pix_fmt = wide ? "rgba64le" : "rgba";
    endcase
    limit = "";
    void'($system($sformatf("rm -f %s", raw_path)));
    if ($system($sformatf("ffmpeg -nostdin -v warning -y -i %s -f rawvideo -pix_fmt %s %s 2> %s.log",
                          j2k_path, pix_fmt, raw_path, raw_path)) != 0) begin
      limit = ffmpeg_feature({raw_path, ".log"});
      why = (limit != "") ? {"ffmpeg cannot decode it, it does not implement \"", limit, "\""} :
          "ffmpeg cannot decode it";
      return 1;
    end
    expected_size = image.width * image.height * channels * container / 8;
    file = hd_tb_file_open(raw_path, 0);
    if (file != null) begin
      for (int value = hd_tb_file_get(file); value >= 0; value = hd_tb_file_get(file))
      raw.push_back(value);
      hd_tb_file_close(file);
    end
    if (raw.size() != expected_size) begin
      why = $sformatf("ffmpeg decoded %0d bytes, expected %0d (%s)", raw.size(), expected_size,
                      pix_fmt);
      return 1;
    end

    // ffmpeg scales samples up to the container, except in its two-channel
    // 16-bit format where it scales them to the deepest component, and it
    // returns signed samples offset by half their range.
    for (int unsigned y = 0; y < image.height; y++) begin
      for (int unsigned x = 0; x < image.width; x++) begin
        for (int c = 0; c < channels; c++) begin
          int index = ((y * image.width + x) * channels + c) * container / 8;
          int value = wide ? {raw[index+1], raw[index]} : raw[index];
          int want = image.samples[c][y*image.width+x];
          if (truncated(x + image.x0, y + image.y0)) continue;
          compared_samples++;
          if (wide && channels == 2) value = value >> (deepest - image.precision[c]);
          else value = value >> (container - image.precision[c]);
          if (image.is_signed[c]) want = want + (1 << (image.precision[c] - 1));
          if (value != want) begin
            why = $sformatf(
                "ffmpeg sample (%0d,%0d) of component %0d is %0d, source %0d",
                x + image.x0,
                y + image.y0,
                c,
                value,
                want
            );
            return 2;
          end
        end
      end
    end
    return 0;
  endfunction

  // OpenJPEG writes one PGX file per component: a text line with sign, depth
  // and size, then big-endian samples of one byte up to eight bits and two
  // above. Values are masked to the precision before the sign is restored.
  function int opj_exact(string case_name, hd_tb_image image, string j2k_path, output string why);
    string base = {work_dir, "/", case_name, ".opj"};
    void'($system($sformatf("rm -f %s_*.pgx", base)));
    if ($system($sformatf("opj_decompress -i %s -o %s.pgx > %s.log 2>&1", j2k_path, base, base)) != 0)
    begin
      why = "opj_decompress cannot decode it";
      return 1;
    end
    for (int c = 0; c < image.ncomp; c++) begin
      byte unsigned raw     [$];
      chandle       file = hd_tb_file_open($sformatf("%s_%0d.pgx", base, c), 0);
      bit           wide = image.precision[c] > 8;
      int unsigned  position = 0;
      if (file == null) begin
        why = $sformatf("opj_decompress wrote no file for component %0d", c);
        return 1;
      end
      for (int value = hd_tb_file_get(file); value >= 0; value = hd_tb_file_get(file))
      raw.push_back(value);
      hd_tb_file_close(file);
      while (position < raw.size() && raw[position] != 8'h0a) position++;
      position++;
      if (raw.size() != position + image.width * image.height * (wide ? 2 : 1)) begin
        why = $sformatf("OpenJPEG component %0d holds %0d bytes after its header", c,
                        raw.size() - position);
        return 1;
      end
      for (int unsigned i = 0; i < image.width * image.height; i++) begin
        int value = wide ? {raw[position], raw[position+1]} : raw[position];
        int want = image.samples[c][i];
        position += wide ? 2 : 1;
        if (truncated(i % image.width + image.x0, i / image.width + image.y0)) continue;
        value = value & ((1 << image.precision[c]) - 1);
        if (image.is_signed[c] && value >= (1 << (image.precision[c] - 1)))
          value -= 1 << image.precision[c];
        if (value != want) begin
          why = $sformatf(
              "OpenJPEG sample (%0d,%0d) of component %0d is %0d, source %0d",
              i % image.width + image.x0,
              i / image.width + image.y0,
              c,
              value,
              want
          );
          return 2;
        end
      end
    end
    return 0;
  endfunction

  // JJ2000 (jai-imageio-jpeg2000) writes every component as 32-bit
  // big-endian words. Its jars come from HD_JJ2000_CLASSPATH, which the
  // Makefile sets, and an empty class path fails the check. 0 exact, 1 not
  // decoded, 2 differs.
  function int jj2000_exact(string case_name, hd_tb_image image, string j2k_path,
                            output string why);
    string        base = {work_dir, "/", case_name, ".jj2000"};
    byte unsigned raw[$];
    chandle       file;
    int unsigned  area = image.width * image.height;
    void'($system($sformatf("rm -f %s.raw", base)));
    if ($system("test -n \"$HD_JJ2000_CLASSPATH\"") != 0) begin
      why = "JJ2000 not run, HD_JJ2000_CLASSPATH is empty";
      return 1;
    end
    if ($system($sformatf("java -cp \"$HD_JJ2000_CLASSPATH\" %s %s %s.raw > %s.log 2>&1",
                          jj2000_source, j2k_path, base, base)) != 0) begin
      why = {"JJ2000 cannot decode it (", base, ".log)"};
      return 1;
    end
    file = hd_tb_file_open({base, ".raw"}, 0);
    if (file != null) begin
      for (int value = hd_tb_file_get(file); value >= 0; value = hd_tb_file_get(file))
      raw.push_back(value);
      hd_tb_file_close(file);
    end
    if (raw.size() != 4 * area * image.ncomp) begin
      why = $sformatf("JJ2000 wrote %0d bytes, expected %0d", raw.size(), 4 * area * image.ncomp);
      return 1;
    end
    for (int c = 0; c < image.ncomp; c++) begin
      for (int unsigned i = 0; i < area; i++) begin
        int unsigned position = 4 * (c * area + i);
        int value = {raw[position], raw[position+1], raw[position+2], raw[position+3]};
        int want = image.samples[c][i];
        if (truncated(i % image.width + image.x0, i / image.width + image.y0)) continue;
        value = value & ((1 << image.precision[c]) - 1);
        if (image.is_signed[c] && value >= (1 << (image.precision[c] - 1)))
          value -= 1 << image.precision[c];
        if (value != want) begin
          why = $sformatf(
              "JJ2000 sample (%0d,%0d) of component %0d is %0d, source %0d",
              i % image.width + image.x0,
              i / image.width + image.y0,
              c,
              value,
              want
          );
          return 2;
        end
      end
    end
    return 0;
  endfunction

  // ffmpeg's decode of the LRCP twin that hd_tb_j2kwalk.py writes: the
  // packets of the codestream, each kept byte for byte, in LRCP order with
  // one tile-part a tile, which steps around ffmpeg's CPRL and RPCL faults.
  // The walk itself fails when the packets do not fill the tile-parts
  // exactly. 0 exact, 1 not decoded, 2 differs.
  function int ffmpeg_twin_exact(string case_name, hd_tb_image image, string j2k_path,
                                 output string why);
    string twin = {work_dir, "/", case_name, ".lrcp.j2k"};
    string limit;
    int    state;
    void'($system({"rm -f ", twin}));
    if ($system($sformatf("python3 %s %s --twin %s > %s.log 2>&1", walk_script, j2k_path, twin, twin))
        != 0) begin
      why = {"the packet walk failed (", twin, ".log)"};
      return 1;
    end
    state = ffmpeg_exact({case_name, ".lrcp"}, image, twin, why, limit);
    return state;
  endfunction

  // ffmpeg's 9/7 check on the LRCP twin, for an image that OpenJPEG refuses
  function int recon_lrcp_twin(string base, string case_name, string j2k_path, output string why);
    string twin = {base, ".lrcp.j2k"};
    why = "";
    void'($system({"rm -f ", twin}));
    if ($system($sformatf("python3 %s %s --twin %s > %s.log 2>&1", walk_script, j2k_path, twin, twin))
        != 0) begin
      why = {" (the packet walk failed, ", twin, ".log)"};
      return 1;
    end
    return recon($sformatf(
                 "python3 %s --params %s.params --source %s.source --stream %s --name %s.lrcp --decoder ",
                 recon_script,
                 base,
                 base,
                 twin,
                 case_name
                 ), {base, ".lrcp"}, case_name, "ffmpeg", why);
  endfunction

  // MCT of the tile that holds a sample
  static function bit tile_mct(hd_tb_entry entries[$], int unsigned x, int unsigned y);
    foreach (entries[i]) begin
      hd_tb_job job = entries[i].job;
      if (x >= job.tx0() && x < job.tx1() && y >= job.ty0() && y < job.ty1()) return job.mct;
    end
    return 0;
  endfunction

  // OpenJPEG's decode of the MCT-free twin (hd_tb_opj_twin.py): the same
  // packets with MCT cleared and components 0 to 2 one bit deeper, so that
  // OpenJPEG returns Y, U and V unclamped. The inverse RCT of T.800 G.2 is
  // applied here in the tiles with MCT. 0 exact, 1 not decoded, 2 differs.
  function int opj_twin_exact(string case_name, hd_tb_image image, hd_tb_entry entries[$],
                              string j2k_path, output string why);
    string twin = {work_dir, "/", case_name, ".twin.j2k"};
    string base = {work_dir, "/", case_name, ".twin"};
    int    decoded [4][$];
    void'($system($sformatf("rm -f %s_*.pgx %s", base, twin)));
    if ($system($sformatf("python3 %s %s %s", twin_script, j2k_path, twin)) != 0) begin
      why = "the twin could not be written";
      return 1;
    end
    if ($system($sformatf("opj_decompress -i %s -o %s.pgx > %s.log 2>&1", twin, base, base)) != 0)
    begin
      why = "opj_decompress cannot decode the twin";
      return 1;
    end
    for (int c = 0; c < image.ncomp && c < 4; c++) begin
      byte unsigned raw     [$];
      int           depth = image.precision[c] + (c < 3 ? 1 : 0);
      int           width = depth <= 8 ? 1 : (depth <= 16 ? 2 : 4);
      int unsigned  position = 0;
      chandle       file = hd_tb_file_open($sformatf("%s_%0d.pgx", base, c), 0);
      if (file == null) begin
        why = $sformatf("opj_decompress wrote no file for component %0d of the twin", c);
        return 1;
      end
      for (int value = hd_tb_file_get(file); value >= 0; value = hd_tb_file_get(file))
      raw.push_back(value);
      hd_tb_file_close(file);
      while (position < raw.size() && raw[position] != 8'h0a) position++;
      position++;
      if (raw.size() != position + image.width * image.height * width) begin
        why = $sformatf("component %0d of the twin holds %0d bytes after its header", c,
                        raw.size() - position);
        return 1;
      end
      // Level-shifted values: the DC shift of the twin's depth is removed
      for (int unsigned i = 0; i < image.width * image.height; i++) begin
        longint value = 0;
        for (int b = 0; b < width; b++) value = (value << 8) | raw[position++];
        value = value & ((64'd1 << depth) - 1);
        if (image.is_signed[c]) begin
          if (value >= (64'd1 << (depth - 1))) value -= 64'd1 << depth;
        end else value -= 64'd1 << (depth - 1);
        decoded[c].push_back(int'(value));
      end
    end
    for (int unsigned i = 0; i < image.width * image.height; i++) begin
      int unsigned x = i % image.width + image.x0;
      int unsigned y = i / image.width + image.y0;
      bit          mct = tile_mct(entries, x, y);
      if (truncated(x, y)) continue;
      for (int c = 0; c < image.ncomp && c < 4; c++) begin
        int value = decoded[c][i];
        int want = image.samples[c][i];
        if (mct && c < 3) begin
          int g = decoded[0][i] - ((decoded[1][i] + decoded[2][i]) >>> 2);
          value = (c == 0) ? decoded[2][i] + g : (c == 1) ? g : decoded[1][i] + g;
        end
        if (!image.is_signed[c]) value += 1 << (image.precision[c] - 1);
        if (value != want) begin
          why = $sformatf(
              "twin sample (%0d,%0d) of component %0d is %0d after the inverse RCT, source %0d",
              x,
              y,
              c,
              value,
              want
          );
          return 2;
        end
      end
    end
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // 9/7 reconstruction against the double-precision model
  // ---------------------------------------------------------------------------

  function void write_lossy_case(string base, hd_tb_image image, hd_tb_entry entries[$]);
    chandle file;
    int     fd = $fopen({base, ".params"}, "w");
    $fwrite(fd, "image %0d %0d %0d %0d %0d\n", image.x0, image.y0, image.width, image.height,
            image.ncomp);
    for (int c = 0; c < image.ncomp; c++)
    $fwrite(fd, "comp %0d %0d %0d\n", c, image.precision[c], image.is_signed[c]);
    foreach (entries[i]) begin
      hd_tb_job job = entries[i].job;
      $fwrite(fd, "tile %0d %0d %0d %0d %0d %0d\n", job.tx0(), job.ty0(), job.tx1(), job.ty1(),
              job.mct, entries[i].expected.all_passes);
      for (int c = 0; c < job.ncomp; c++) begin
        $fwrite(fd, "tcomp %0d %0d %0d", c, job.comp[c].irreversible, job.comp[c].levels);
        for (int b = 0; b <= 3 * job.comp[c].levels; b++)
        $fwrite(fd, " %0d %0d", job.comp[c].step_exp[b], job.comp[c].step_mant[b]);
        $fwrite(fd, "\n");
      end
      for (int k = 0; k < entries[i].expected.quantized.size();) begin
        int count = entries[i].expected.quantized[k+5] * entries[i].expected.quantized[k+6];
        $fwrite(fd, "block");
        for (int n = 0; n < 7 + count; n++) $fwrite(fd, " %0d", entries[i].expected.quantized[k+n]);
        $fwrite(fd, "\n");
        k += 7 + count;
      end
    end
    $fclose(fd);

    file = hd_tb_file_open({base, ".source"}, 1);
    for (int c = 0; c < image.ncomp; c++)
    foreach (image.samples[c][i])
    for (int b = 0; b < 4; b++) hd_tb_file_put(file, (image.samples[c][i] >> (8 * b)) & 8'hff);
    hd_tb_file_close(file);
  endfunction

  // A failed check ends the test after the other images, so that every
  // image of the test prints its figures
  function void check_lossy(string case_name, hd_tb_image image, hd_tb_entry entries[$],
                            string j2k_path, bit ffmpeg_only);
    string base = {work_dir, "/", case_name};
    string fault = ffmpeg_fault_class(entries);
    string command;
    string refusal;
    string limit;
    int    status;
    int    complete = 0;
    foreach (entries[i]) complete += entries[i].expected.all_passes;
    if (complete == 0) begin
      lossy_unjudged++;
      hd_tb_report::info({
                         "RECON97 ",
                         case_name,
                         ": not judged, every tile leaves passes out, which the double model does not"
                         });
      return;
    end
    if (complete < entries.size())
      hd_tb_report::info($sformatf(
                         "%s: 9/7 accuracy judged on the %0d of %0d tiles that send every pass",
                         case_name,
                         complete,
                         entries.size()
                         ));
    write_lossy_case(base, image, entries);
    command = $sformatf(
        "python3 %s --params %s.params --source %s.source --stream %s --name %s --decoder ",
        recon_script,
        base,
        base,
        j2k_path,
        case_name
    );
    if (fault == "ROI") begin
      hd_tb_report::info({case_name, ": decoded by OpenJPEG, because ffmpeg 7.1 misdecodes ROI blocks"});
      if (recon(command, base, case_name, "opj", refusal) != 0)
        hd_tb_report::late_error({case_name, ": 9/7 reconstruction check failed on OpenJPEG", refusal,
                                  recon_miss});
      else lossy_checked++;
      return;
    end
    status = recon(command, base, case_name, "ffmpeg", refusal);
    if (status == 0) begin
      lossy_checked++;
      return;
    end
    // A refusal that names a feature ffmpeg does not implement is a decoder
    // limit: the check falls back to OpenJPEG's decode and the case is listed
    limit = (status == 3) ? ffmpeg_feature({base, ".ffmpeg.recon.refused"}) : "";
    if (ffmpeg_only) begin
      hd_tb_report::late_error({case_name, ": 9/7 reconstruction check failed on ffmpeg", refusal,
                                recon_miss, ", and OpenJPEG cannot decode its deepest block"});
      return;
    end
    if (limit != "" || fault != "") begin
      string opj_refusal;
      string twin_refusal;
      int    opj_status = recon(command, base, case_name, "opj", opj_refusal);
      if (opj_status == 0 && limit != "") begin
        lossy_checked++;
        note_limit(case_name, limit, fault, "the 9/7 check passes on OpenJPEG's decode");
        return;
      end
      // OpenJPEG refuses it too: in ffmpeg's CPRL and RPCL fault classes
      // ffmpeg reads the same packets in LRCP order
      if (opj_status == 3 && (fault == "CPRL" || fault == "RPCL")) begin
        if (recon_lrcp_twin(base, case_name, j2k_path, twin_refusal) == 0) begin
          lossy_checked++;
          ffmpeg_twins++;
          if (limit != "")
            note_limit(case_name, limit, fault, {"OpenJPEG refuses it", opj_refusal,
                                                 ", and the 9/7 check passes on ffmpeg's decode of the LRCP twin"});
          else begin
            ffmpeg_waived++;
            hd_tb_report::info({"WAIVED ", case_name, ": ffmpeg fails the 9/7 check", refusal,
                                " in its known fault class ", fault, ", OpenJPEG refuses it", opj_refusal,
                                ", and the check passes on ffmpeg's decode of the LRCP twin"});
          end
        end else
          hd_tb_report::late_error({case_name, ": 9/7 reconstruction check failed", refusal,
                                    "; OpenJPEG refuses it", opj_refusal, "; on ffmpeg's LRCP twin",
                                    twin_refusal == "" ? " it fails too" : twin_refusal});
        return;
      end
      if (opj_status != 0) begin
        hd_tb_report::late_error({case_name, ": 9/7 reconstruction check failed", refusal,
                                  limit != "" ? {", ffmpeg does not implement \"", limit, "\""} : "",
                                  "; on OpenJPEG", opj_refusal == "" ? " it fails too" : opj_refusal});
        return;
      end
    end
    if (fault != "") begin
      ffmpeg_waived++;
      lossy_checked++;
      hd_tb_report::info({
                         "WAIVED ",
                         case_name,
                         ": ffmpeg fails the 9/7 check, OpenJPEG passes it, known ffmpeg fault class ",
                         fault
                         });
      return;
    end
    hd_tb_report::late_error({case_name, ": 9/7 reconstruction check failed", refusal, recon_miss});
  endfunction

  // Runs the double model on the encoder's indices and keeps the largest
  // PSNR difference of the judged components, of the others, and of the
  // decoder's reconstruction, which is reported only. Judged components
  // beyond the 0.2 dB limit go in recon_miss. Returns the script's
  // status: 0 passed, 1 failed, 3 the decoder refused the codestream, with
  // its messages in the result path with .refused appended and the first
  // error line in refusal.
  function int recon(string command, string base, string case_name, string decoder,
                     output string refusal);
    string result_path = {base, ".", decoder, ".recon"};
    int    status;
    int    fd;
    refusal = "";
    recon_miss = "";
    void'($system({"rm -f ", result_path, " ", result_path, ".refused"}));
    status = $system({command, decoder, " --result ", result_path});
    fd = $fopen({result_path, ".refused"}, "r");
    if (fd != 0) begin
      string line;
      if ($fgets(line, fd) > 0) refusal = {" (", decoder, " refused it: ", line.substr(0, line.len() - 2), ")"};
      $fclose(fd);
      return 3;
    end
    fd = $fopen(result_path, "r");
    if (fd == 0) begin
      hd_tb_report::error({case_name, ": the 9/7 model wrote no result for ", decoder});
      return 1;
    end
    while (!$feof(fd)) begin
      int  comp;
      int  judged;
      real difference;
      real decoded_db;
      real model_db;
      real encoder_db;
      real decoder_difference;
      if ($fscanf(fd, "%d %d %f %f %f %f %f", comp, judged, difference, encoder_db, model_db,
                  decoded_db, decoder_difference) != 7)
        break;
      if (judged && difference > 0.2)
        recon_miss = {recon_miss, $sformatf(
                      ", component %0d %0.3f dB from the double model (%0.3f against %0.3f dB), %0.3f dB beyond the 0.2 dB limit",
                      comp, difference, encoder_db, model_db, difference - 0.2)};
      if (judged && difference > worst_judged) begin
        worst_judged      = difference;
        worst_judged_case = $sformatf("%s comp %0d, encoder %0.3f against %0.3f dB", case_name,
                                      comp, encoder_db, model_db);
      end
      if (!judged && difference > worst_unjudged) begin
        worst_unjudged      = difference;
        worst_unjudged_case = $sformatf("%s comp %0d, encoder %0.3f against %0.3f dB", case_name,
                                        comp, encoder_db, model_db);
      end
      if (decoder_difference > worst_decoder) begin
        worst_decoder      = decoder_difference;
        worst_decoder_case = $sformatf("%s comp %0d %s, %0.3f against %0.3f dB", case_name, comp,
                                       decoder, decoded_db, model_db);
      end
      judged_components += judged;
    end
    $fclose(fd);
    return status;
  endfunction

  function void summary();
    hd_tb_report::info($sformatf(
                       "budgeted layers %0d, above the lossless size %0d, below 97%% in a case of the fill table %0d (lowest %0.2f%%, %s), below 97%% otherwise %0d, lowest fill %0.2f%% (%s)",
                       budget_layers,
                       filled_layers,
                       excused_layers,
                       excused_layers ? 100.0 * lowest_excused : 0.0,
                       lowest_excused_case,
                       short_layers,
                       filled_layers ? 100.0 * lowest_fill : 0.0,
                       lowest_fill_case
                       ));
    hd_tb_report::info($sformatf(
                       "reversible images with tiles that leave passes out %0d, their tiles %0d, samples compared outside them %0d",
                       truncated_images,
                       truncated_tiles,
                       partial_samples
                       ));
    hd_tb_report::info($sformatf(
                       "packet spans checked for 0xFF %0d, waived: ffmpeg %0d, OpenJPEG %0d, no decoder %0d, beyond both decoders' planes %0d; ROI with bypass read exactly by ffmpeg %0d, by JJ2000 %0d; 9/7 images judged %0d, not judged %0d",
                       checked_spans,
                       ffmpeg_waived,
                       opj_waived,
                       unconfirmed,
                       model_only,
                       roi_bypass_read,
                       jj2000_read,
                       lossy_checked,
                       lossy_unjudged
                       ));
    if (grid_twins > 0)
      hd_tb_report::info($sformatf("GRID TWINS: %0d images decoded from their grid twins", grid_twins));
    if (ffmpeg_limits > 0 || opj_twins > 0 || ffmpeg_twins > 0) begin
      string names = "";
      foreach (limit_cases[i]) names = {names, i ? ", " : "", limit_cases[i]};
      hd_tb_report::info($sformatf(
                         "DECODER LIMITS: %0d images in which ffmpeg states a feature it does not implement (%s), judged on another decoder; twins read: OpenJPEG MCT-free %0d, ffmpeg LRCP %0d",
                         ffmpeg_limits,
                         names,
                         opj_twins,
                         ffmpeg_twins
                         ));
    end
    if (judged_components > 0)
      hd_tb_report::info($sformatf(
                         "RECON97 worst judged difference %0.3f dB, margin %0.3f dB to the 0.2 dB limit, over %0d components (%s)",
                         worst_judged,
                         0.2 - worst_judged,
                         judged_components,
                         worst_judged_case
                         ));
    else hd_tb_report::info("RECON97 no 9/7 component judged");
    if (worst_unjudged >= 0.0)
      hd_tb_report::info($sformatf("RECON97 largest difference of a component not judged %0.3f dB (%s)",
                                   worst_unjudged, worst_unjudged_case));
    if (worst_decoder >= 0.0)
      hd_tb_report::info($sformatf("RECON97 largest decoder difference, reported only, %0.3f dB (%s)",
                                   worst_decoder, worst_decoder_case));
  endfunction
endclass
