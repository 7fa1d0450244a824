Known issues
============

This list holds every failing test, missed target and feature not yet built.
Each line gives the reason. Work may land with entries here, but a release
has all its features and no known data corruption or hang.

Features not yet built
----------------------

.. list-table::
   :header-rows: 1

   * - Item
     - Reason
   * - Shootdown controller (``alp_shootdown``)
     - Not built yet. The fence ports hold ``fence_req_ready_o`` low and the
       invalidation channel is idle, so no fence or tag-policy command is
       carried out.
   * - Tag-attribute engine (``alp_tag_engine``)
     - Not built yet. Walk results reach the slices with tag attributes off
       and full page size.
   * - Control block (``alp_ctrl``)
     - Not built yet. The APB port answers every access with ``pslverr`` and
       the settings stay at their reset values.
   * - Two-stage translation
     - G-stage walks and the G-stage walk caches are not built yet.
   * - Coverage, formal and mutant targets
     - Not built yet.
   * - Layout (``make pnr``) and full-size synthesis (``make synth``)
     - Not run yet.
   * - Agreement runs against an ISA simulator
     - Not built yet.

Failing tests
-------------

None listed.

Missed targets
--------------

No target has been measured yet.
