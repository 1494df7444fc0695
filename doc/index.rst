Dronne-GNSS baseband
====================

.. toctree::
   :maxdepth: 2

   architecture
   interface
   units/drn_fe
   units/drn_snap
   units/drn_acq
   units/drn_cgen
   units/drn_corr
   units/drn_trk
   units/drn_fsync
   units/drn_ldpc
   units/drn_msg
   units/drn_time
   units/drn_host
   verification
   design_review
   known_issues
