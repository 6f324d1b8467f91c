..
   ----------------------------------------------------------------------------
   index.rst : contents of the block documentation
   ----------------------------------------------------------------------------

=========================
Heathfield-BISR documents
=========================

Heathfield-BISR is an in-field reliability controller for 256 KiB of SRAM in
eight banks, with Hsiao SEC-DED (72,64) correction, 64 spare words per bank
behind a two-ended remap CAM, a transparent March test, diagnosis and online
repair. The interface specification defines what is seen at the ports and
registers, and the tests are written from it. The architecture describes how
the block meets it, the design review keeps the faults found in the plan and
by the protocol models with their fixes, the protocol models document the
checked ownership rules, and the verification plan lists the tests and
targets.

.. toctree::
   :maxdepth: 2

   interface
   architecture
   design_review
   protocol_models
   verification
