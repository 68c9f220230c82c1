======================================
dovetail-fir: documents of every block
======================================

The repository holds a family of blocks for the digital front end behind sigma-delta and SAR
converters. Each block is usable alone and has a specification (what it does, cycle by cycle),
an integration guide (how to choose its parameters from an integrator's figures) and a test
plan (what its tests check). The shared cells have one specification for all of them.

==========================================  ==========================================================
block                                       documents
==========================================  ==========================================================
shared cells (``dsp_reset_sync``,           `specification <common/spec.rst>`__
``dsp_skid_buf``, ``dsp_axil_slave``,
``dsp_commit_check``, ``dsp_coeff_bank``,
``dsp_final_add``)
FIR filter core (``fir``)                   `specification <fir/spec.rst>`__,
                                            `integration guide <fir/integration.rst>`__,
                                            `test plan <fir/testplan.rst>`__,
                                            `formal proofs <fir/formal.rst>`__
offset and gain correction (``ogc``)        `specification <ogc/spec.rst>`__,
                                            `integration guide <ogc/integration.rst>`__,
                                            `test plan <ogc/testplan.rst>`__,
                                            `formal proofs <ogc/formal.rst>`__
CIC decimator (``cic``)                     `specification <cic/spec.rst>`__,
                                            `integration guide <cic/integration.rst>`__,
                                            `test plan <cic/testplan.rst>`__,
                                            `formal proofs <cic/formal.rst>`__
biquad IIR cascade (``bq``)                 `specification <bq/spec.rst>`__,
                                            `integration guide <bq/integration.rst>`__,
                                            `test plan <bq/testplan.rst>`__,
                                            `formal proofs <bq/formal.rst>`__
lattice FIR (``lat``)                       `specification <lat/spec.rst>`__,
                                            `integration guide <lat/integration.rst>`__,
                                            `test plan <lat/testplan.rst>`__,
                                            `formal proofs <lat/formal.rst>`__
polyphase half-band decimator (``hbd``)     `specification <hbd/spec.rst>`__,
                                            `integration guide <hbd/integration.rst>`__,
                                            `test plan <hbd/testplan.rst>`__,
                                            `formal proofs <hbd/formal.rst>`__
==========================================  ==========================================================
