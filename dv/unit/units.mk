# filled per unit
