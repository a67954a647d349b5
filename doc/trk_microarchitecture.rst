Kalman tracker microarchitecture
================================

This page describes how the units of the tracker talk to each other. The
ports, registers and numerics seen from outside are in trk_interface.rst.
Types and widths named here are in ``rtl/lh_trk_pkg.sv`` and the wiring is
in ``rtl/lh_trk.sv``.

Units
-----

==================  ==========================================================
Unit                Job
==================  ==========================================================
``lh_trk_ctrl``     APB registers, job queue, configuration copy, phase
                    sequencing, ``ID_NEXT`` and the last time stamp,
                    ``TRACK_CLEAR`` and ``ABORT``, counters, interrupts,
                    clock-gate request
``lh_trk_fetch``    list header reads and checks, entry bursts, entry
                    conversion, measurement RAM (1,024 words), the AR and R
                    channels
``lh_trk_predict``  ``tau`` and ``Q`` per job, then ``x-``, ``P-``, ``S``,
                    ``D``, its reciprocal and ``S^-1`` per live slot into the
                    working set (64 words)
``lh_trk_assoc``    gate pipeline at two pairs per clock, nearest pick per
                    track, claims per measurement, rounds, in-any-gate flags
``lh_trk_update``   track table (64 words), update or coast per slot,
                    confirmation and deletion, strongest-first births, the
                    commit, track list entries in slot order
``lh_trk_wr``       track list headers and entries, the AW, W and B channels
``lh_trk``          top: the units, the AXI port, the clock gate
==================  ==========================================================

``lh_trk_ctrl`` runs on the free clock. The other units run on the gated
clock from one ``lh_clock_gate`` driven by the control unit's registered
request. State that must live across the gate's idle time and be written by
software (``ID_NEXT``, the last time stamp) is kept in the control unit.

Phases
------

Control sequences every job through the same steps, with one-cycle pulses:

1. ``job_start`` with the job (``lh_trk_job_t``) and the configuration copy
   (``lh_trk_cfg_t``), held steady to the job's end. The fetch unit and the
   writer start.
2. The fetch unit pulses ``info_valid`` once with ``lh_trk_list_info_t``
   when its first header read has returned (or failed, or was dropped by an
   abort), and then ``fetch_done`` once with ``lh_trk_fetch_result_t`` after
   every read of the job has returned. The result is held until the next
   ``job_start``.
3. If the result is usable and no abort came, control pulses
   ``predict_start``. Predict pulses ``predict_done`` after its last working
   set write.
4. Control pulses ``assoc_start``. Association pulses ``assoc_done`` with its
   per-slot results (``lh_trk_assign_t``) and in-any-gate flags final.
5. Control pulses ``update_start``, the commit. Update pulses
   ``update_done`` with ``lh_trk_update_result_t`` after its last entry has
   been taken by the writer. Control then takes the list's time stamp as the
   last time stamp, ``id_next`` as ``ID_NEXT``, and ``live`` for
   ``STATUS.LIVE``.
6. Control pulses ``finish``. The writer writes the final header once every
   earlier write has its response, and pulses ``job_done`` with the flags and
   the header's own error bit.

``abort`` is a one-cycle pulse while a job runs. Fetch stops issuing reads,
completes its outstanding bursts and ends with ``fetch_done``. Predict and
association drop their work and return to idle without a done pulse, and
control goes on to ``finish``. Update ignores it. The writer latches it until
it issues the final header, and from then on drops the entries it has not
issued, still taking them from update. Control never pulses ``update_start``
in or after an abort cycle.

``clear`` is a one-cycle pulse from control while no job runs, with the
gate open. Update clears its live and confirmed flags and answers with
``clear_done``.

Read ports
----------

Every RAM has one port. A read has its data on the port in the cycle after
the read strobe only. The measurement RAM sits in the fetch unit, the
working set in predict and the track table in update. The phases never
overlap, so ``lh_trk`` joins the read strobes and addresses of the two
readers of each RAM with a plain OR and mux, and each unit reads only while
its phase runs.

=================  ===========  ==============================================
RAM                Owner        Readers (phase)
=================  ===========  ==============================================
measurements       fetch        association, update
working set        predict      association, update
track table        update       predict
in-any-gate flags  association  update (read with the measurement, same
                                address, data in the next cycle)
=================  ===========  ==============================================

Update exports the live and confirmed flags of the 64 slots from flops, and
predict the ``gated`` flags (predicted with a positive determinant) and
``det_bad`` flags (deleted for the determinant), so no unit searches a RAM to
find its slots.

Unit ports
----------

Every unit has ``i_clk`` and ``i_rst_n``. Ports listed as a pair are
``o_x_valid``/``i_x_ready`` streams that follow the AXI4-Stream rules.

``lh_trk_ctrl``: the APB ports and ``o_irq``; ``o_job_start``, ``o_job``,
``o_cfg``, ``o_abort``; ``o_predict_start``, ``o_assoc_start``,
``o_update_start``, ``o_finish``, ``o_clear``; ``o_last_ts``,
``o_last_ts_valid``, ``o_id_next``; ``i_info_valid``, ``i_info``;
``i_fetch_done``, ``i_fetch_result``; ``i_predict_done``;
``i_assoc_done``; ``i_update_done``, ``i_update_result``;
``i_clear_done``; ``i_job_done``, ``i_done_flags``, ``i_done_header_error``;
``i_fetch_axi_error``, ``i_wr_axi_error``; ``o_cg_en``.

``lh_trk_fetch``: ``i_job_start``, ``i_job``, ``i_cfg``, ``i_last_ts``,
``i_last_ts_valid``, ``i_abort``; the AR and R ports; ``o_info_valid``,
``o_info``; ``o_done``, ``o_result``; ``i_meas_rd_en``,
``i_meas_rd_addr``, ``o_meas_rd_data``; ``o_axi_error``.

``lh_trk_predict``: ``i_start``, ``i_cfg``, ``i_fetch_result``,
``i_abort``, ``i_live``; ``o_tbl_rd_en``, ``o_tbl_rd_addr``,
``i_tbl_rd_data``; ``i_ws_rd_en``, ``i_ws_rd_addr``, ``o_ws_rd_data``;
``o_gated``, ``o_det_bad``; ``o_done``.

``lh_trk_assoc``: ``i_start``, ``i_cfg``, ``i_fetch_result``, ``i_abort``,
``i_gated``, ``i_confirmed``; ``o_meas_rd_en``, ``o_meas_rd_addr``,
``i_meas_rd_data``; ``o_ws_rd_en``, ``o_ws_rd_addr``, ``i_ws_rd_data``;
``o_assign`` (one ``lh_trk_assign_t`` per slot, from flops);
``i_gate_rd_en``, ``i_gate_rd_addr``, ``o_gate_rd_data``; ``o_done``.

``lh_trk_update``: ``i_start``, ``i_cfg``, ``i_fetch_result``,
``i_id_next``, ``i_clear``, ``o_clear_done``; ``i_tbl_rd_en``,
``i_tbl_rd_addr``, ``o_tbl_rd_data``; ``o_live``, ``o_confirmed``;
``i_gated``, ``i_det_bad``, ``i_assign``; ``o_ws_rd_en``,
``o_ws_rd_addr``, ``i_ws_rd_data``; ``o_meas_rd_en``, ``o_meas_rd_addr``,
``i_meas_rd_data``, ``i_gate_rd_data``; ``o_entry`` stream
(``lh_trk_entry_t``); ``o_done``, ``o_result``.

``lh_trk_wr``: ``i_job_start``, ``i_job``, ``i_abort``; ``i_info_valid``,
``i_info``; ``i_fetch_done``, ``i_fetch_result``; ``i_update_done``,
``i_update_result``; ``i_entry`` stream; ``i_finish``; the AW, W and B
ports; ``o_job_done``, ``o_done_flags``, ``o_done_header_error``;
``o_axi_error``.

The measurement read port of update also reads the in-any-gate flag, at the
same address, so ``lh_trk`` drives the association unit's
``i_gate_rd_en``/``i_gate_rd_addr`` from update's measurement read.
